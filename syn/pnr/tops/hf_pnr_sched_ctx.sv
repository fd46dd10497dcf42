// Layout top of the AXI contexts

module hf_pnr_sched_ctx
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_rt_cfg_t rt_cfg_i,

    // Allocation by the check stage
    input  logic                    alloc_rd_i,
    input  logic                    alloc_wr_i,
    input  logic                    alloc_bg_i,
    input  logic [   HF_HOST_W-1:0] alloc_host_i,
    output logic [   HF_RCTX_W-1:0] rd_free_idx_o,
    output logic [   HF_WCTX_W-1:0] wr_free_idx_o,
    output logic [Cfg.NumHosts-1:0] rd_ok_o,
    output logic [Cfg.NumHosts-1:0] wr_ok_o,
    output logic [Cfg.NumHosts-1:0] rd_cap_ok_o,
    output logic [Cfg.NumHosts-1:0] wr_cap_ok_o,
    output logic                    bg_ok_o,

    // Context records one cycle after allocation
    input logic                           rec_rd_i,
    input logic                           rec_rd_lock_i,
    input logic                           rec_wr_i,
    input logic                           rec_bg_i,
    input logic       [    HF_RCTX_W-1:0] rec_rctx_i,
    input logic       [    HF_WCTX_W-1:0] rec_wctx_i,
    input logic       [HF_SUB_LINE_W-1:0] rec_line_i,
    input hf_layout_t                     rec_layout_i,
    input logic       [    HF_HOST_W-1:0] rec_host_i,

    // Retirement
    input logic                 rctx_unmatch_valid_i,
    input logic [HF_RCTX_W-1:0] rctx_unmatch_id_i,
    input logic                 rctx_free_valid_i,
    input logic [HF_RCTX_W-1:0] rctx_free_id_i,
    input logic                 wctx_unmatch_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_unmatch_id_i,
    input logic                 wctx_bg_unmatch_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_bg_unmatch_id_i,
    input logic                 wctx_held_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_held_id_i,
    input logic                 wctx_free_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_free_id_i,

    // Line tables for the check stage
    output logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line_o,
    output logic [Cfg.RdCtx-1:0]                    rd_match_o,
    output logic [Cfg.RdCtx-1:0]                    rd_lock_o,
    output logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line_o,
    output logic [Cfg.WrCtx-1:0]                    wr_match_o,
    output logic [Cfg.WrCtx-1:0]                    wr_held_o,

    // Write-back lookup
    input  logic       [    HF_WCTX_W-1:0] wbk_wctx_i,
    output logic       [HF_SUB_LINE_W-1:0] wbk_line_o,
    output hf_layout_t                     wbk_layout_o
);

  hf_sched_ctx #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .rt_cfg_i               (rt_cfg_i),
      .alloc_rd_i             (alloc_rd_i),
      .alloc_wr_i             (alloc_wr_i),
      .alloc_bg_i             (alloc_bg_i),
      .alloc_host_i           (alloc_host_i),
      .rd_free_idx_o          (rd_free_idx_o),
      .wr_free_idx_o          (wr_free_idx_o),
      .rd_ok_o                (rd_ok_o),
      .wr_ok_o                (wr_ok_o),
      .rd_cap_ok_o            (rd_cap_ok_o),
      .wr_cap_ok_o            (wr_cap_ok_o),
      .bg_ok_o                (bg_ok_o),
      .rec_rd_i               (rec_rd_i),
      .rec_rd_lock_i          (rec_rd_lock_i),
      .rec_wr_i               (rec_wr_i),
      .rec_bg_i               (rec_bg_i),
      .rec_rctx_i             (rec_rctx_i),
      .rec_wctx_i             (rec_wctx_i),
      .rec_line_i             (rec_line_i),
      .rec_layout_i           (rec_layout_i),
      .rec_host_i             (rec_host_i),
      .rctx_unmatch_valid_i   (rctx_unmatch_valid_i),
      .rctx_unmatch_id_i      (rctx_unmatch_id_i),
      .rctx_free_valid_i      (rctx_free_valid_i),
      .rctx_free_id_i         (rctx_free_id_i),
      .wctx_unmatch_valid_i   (wctx_unmatch_valid_i),
      .wctx_unmatch_id_i      (wctx_unmatch_id_i),
      .wctx_bg_unmatch_valid_i(wctx_bg_unmatch_valid_i),
      .wctx_bg_unmatch_id_i   (wctx_bg_unmatch_id_i),
      .wctx_held_valid_i      (wctx_held_valid_i),
      .wctx_held_id_i         (wctx_held_id_i),
      .wctx_free_valid_i      (wctx_free_valid_i),
      .wctx_free_id_i         (wctx_free_id_i),
      .rd_line_o              (rd_line_o),
      .rd_match_o             (rd_match_o),
      .rd_lock_o              (rd_lock_o),
      .wr_line_o              (wr_line_o),
      .wr_match_o             (wr_match_o),
      .wr_held_o              (wr_held_o),
      .wbk_wctx_i             (wbk_wctx_i),
      .wbk_line_o             (wbk_line_o),
      .wbk_layout_o           (wbk_layout_o)
  );

endmodule
