// Layout top of the write records

module hf_pnr_rdbuf_wrec
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI write responses
    input  logic      b_valid_i,
    input  hf_axi_b_t b_i,
    output logic      b_ready_o,

    // Write records from the scheduler
    input logic                            wr_issue_valid_i,
    input logic        [    HF_WCTX_W-1:0] wr_issue_ctx_i,
    input hf_wr_meta_t                     wr_issue_meta_i,
    input logic        [HF_SUB_LINE_W-1:0] wr_issue_line_i,

    // Context retirement to the scheduler
    output logic                 wctx_unmatch_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_unmatch_id_o,
    output logic                 wctx_bg_unmatch_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_bg_unmatch_id_o,
    output logic                 wctx_held_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_held_id_o,
    output logic                 wctx_free_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_free_id_o,

    // Memory access complete, to the tracker
    output logic                  done_valid_o,
    output logic [HF_ENTRY_W-1:0] done_entry_o,
    output logic [ HF_HOST_W-1:0] done_host_o,

    // Host completions
    output logic                 cpl_valid_o,
    output logic [HF_HOST_W-1:0] cpl_host_o,
    output cpl_t                 cpl_o,

    // Background sequences: skipped write-backs, lock releases and completions
    input  logic                        skip_valid_i,
    input  hf_bg_done_t                 skip_i,
    output logic                        skip_ready_o,
    input  logic                        bg_unlock_valid_i,
    input  logic        [HF_WCTX_W-1:0] bg_unlock_wctx_i,
    output logic                        bg_done_valid_o,
    output hf_bg_done_t                 bg_done_o,

    // Write error responses of host writes and merges
    output logic                 wr_err_valid_o,
    output logic [HF_HOST_W-1:0] wr_err_host_o
);

  hf_rdbuf_wrec #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .b_valid_i              (b_valid_i),
      .b_i                    (b_i),
      .b_ready_o              (b_ready_o),
      .wr_issue_valid_i       (wr_issue_valid_i),
      .wr_issue_ctx_i         (wr_issue_ctx_i),
      .wr_issue_meta_i        (wr_issue_meta_i),
      .wr_issue_line_i        (wr_issue_line_i),
      .wctx_unmatch_valid_o   (wctx_unmatch_valid_o),
      .wctx_unmatch_id_o      (wctx_unmatch_id_o),
      .wctx_bg_unmatch_valid_o(wctx_bg_unmatch_valid_o),
      .wctx_bg_unmatch_id_o   (wctx_bg_unmatch_id_o),
      .wctx_held_valid_o      (wctx_held_valid_o),
      .wctx_held_id_o         (wctx_held_id_o),
      .wctx_free_valid_o      (wctx_free_valid_o),
      .wctx_free_id_o         (wctx_free_id_o),
      .done_valid_o           (done_valid_o),
      .done_entry_o           (done_entry_o),
      .done_host_o            (done_host_o),
      .cpl_valid_o            (cpl_valid_o),
      .cpl_host_o             (cpl_host_o),
      .cpl_o                  (cpl_o),
      .skip_valid_i           (skip_valid_i),
      .skip_i                 (skip_i),
      .skip_ready_o           (skip_ready_o),
      .bg_unlock_valid_i      (bg_unlock_valid_i),
      .bg_unlock_wctx_i       (bg_unlock_wctx_i),
      .bg_done_valid_o        (bg_done_valid_o),
      .bg_done_o              (bg_done_o),
      .wr_err_valid_o         (wr_err_valid_o),
      .wr_err_host_o          (wr_err_host_o)
  );

endmodule
