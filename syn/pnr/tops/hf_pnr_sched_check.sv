// Layout top of the line-order check

module hf_pnr_sched_check
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_rank_state_t [HF_RANKS-1:0] rank_i,

    // Check stage registers
    input logic                     b_valid_i,
    input logic                     b_wbk_i,
    input logic                     b_bg_i,
    input hf_kind_e                 b_kind_i,
    input logic                     b_demand_i,
    input logic                     b_squash_i,
    input logic     [HF_HOST_W-1:0] b_host_i,
    input hf_desc_t                 b_desc_i,

    // Context tables
    input logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line_i,
    input logic [Cfg.RdCtx-1:0]                    rd_match_i,
    input logic [Cfg.RdCtx-1:0]                    rd_lock_i,
    input logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line_i,
    input logic [Cfg.WrCtx-1:0]                    wr_match_i,
    input logic [Cfg.WrCtx-1:0]                    wr_held_i,

    // Resources
    input logic [   HF_RCTX_W-1:0] rd_free_idx_i,
    input logic [   HF_WCTX_W-1:0] wr_free_idx_i,
    input logic [Cfg.NumHosts-1:0] rd_ok_i,
    input logic [Cfg.NumHosts-1:0] wr_ok_i,
    input logic [Cfg.NumHosts-1:0] rd_cap_ok_i,
    input logic [Cfg.NumHosts-1:0] wr_cap_ok_i,
    input logic                    ar_ok_i,
    input logic                    wq_ok_i,
    input logic                    bg_ok_i,

    // Decision
    output logic                    issue_o,
    output logic                    bg_issue_o,
    output logic                    bg_drop_o,
    input  logic                    bg_drop_room_i,
    output logic                    alloc_bg_o,
    output logic                    bg_parked_o,
    output logic [Cfg.NumHosts-1:0] pop_o,
    output logic                    alloc_rd_o,
    output logic                    alloc_wr_o,
    output logic                    use_ar_o,
    output logic                    use_wq_o,
    output logic [Cfg.NumHosts-1:0] parked_o,

    // Hosts with a command in the check or park stage, and removed heads
    output logic [Cfg.NumHosts-1:0] hold_o,
    input  logic [Cfg.NumHosts-1:0] drop_i,

    // Issue stage registers
    output logic                       c_valid_o,
    output logic                       c_read_o,
    output logic                       c_write_o,
    output logic                       c_rmw_o,
    output logic                       c_bg_o,
    output hf_kind_e                   c_kind_o,
    output logic                       c_demand_o,
    output logic       [HF_HOST_W-1:0] c_host_o,
    output hf_desc_t                   c_desc_o,
    output logic       [HF_RCTX_W-1:0] c_rctx_o,
    output logic       [HF_WCTX_W-1:0] c_wctx_o,
    output hf_layout_t                 c_layout_o,
    output hf_layout_t                 c_wr_layout_o
);

  hf_sched_check #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rank_i        (rank_i),
      .b_valid_i     (b_valid_i),
      .b_wbk_i       (b_wbk_i),
      .b_bg_i        (b_bg_i),
      .b_kind_i      (b_kind_i),
      .b_demand_i    (b_demand_i),
      .b_squash_i    (b_squash_i),
      .b_host_i      (b_host_i),
      .b_desc_i      (b_desc_i),
      .rd_line_i     (rd_line_i),
      .rd_match_i    (rd_match_i),
      .rd_lock_i     (rd_lock_i),
      .wr_line_i     (wr_line_i),
      .wr_match_i    (wr_match_i),
      .wr_held_i     (wr_held_i),
      .rd_free_idx_i (rd_free_idx_i),
      .wr_free_idx_i (wr_free_idx_i),
      .rd_ok_i       (rd_ok_i),
      .wr_ok_i       (wr_ok_i),
      .rd_cap_ok_i   (rd_cap_ok_i),
      .wr_cap_ok_i   (wr_cap_ok_i),
      .ar_ok_i       (ar_ok_i),
      .wq_ok_i       (wq_ok_i),
      .bg_ok_i       (bg_ok_i),
      .issue_o       (issue_o),
      .bg_issue_o    (bg_issue_o),
      .bg_drop_o     (bg_drop_o),
      .bg_drop_room_i(bg_drop_room_i),
      .alloc_bg_o    (alloc_bg_o),
      .bg_parked_o   (bg_parked_o),
      .pop_o         (pop_o),
      .alloc_rd_o    (alloc_rd_o),
      .alloc_wr_o    (alloc_wr_o),
      .use_ar_o      (use_ar_o),
      .use_wq_o      (use_wq_o),
      .parked_o      (parked_o),
      .hold_o        (hold_o),
      .drop_i        (drop_i),
      .c_valid_o     (c_valid_o),
      .c_read_o      (c_read_o),
      .c_write_o     (c_write_o),
      .c_rmw_o       (c_rmw_o),
      .c_bg_o        (c_bg_o),
      .c_kind_o      (c_kind_o),
      .c_demand_o    (c_demand_o),
      .c_host_o      (c_host_o),
      .c_desc_o      (c_desc_o),
      .c_rctx_o      (c_rctx_o),
      .c_wctx_o      (c_wctx_o),
      .c_layout_o    (c_layout_o),
      .c_wr_layout_o (c_wr_layout_o)
  );

endmodule
