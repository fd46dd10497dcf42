// Layout top of the line-order check and its contexts

module hf_pnr_sched_track
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and rank state
    input hf_rt_cfg_t                    rt_cfg_i,
    input hf_rank_state_t [HF_RANKS-1:0] rank_i,

    // Hosts open to the response switch
    input logic [Cfg.NumHosts-1:0] host_open_i,

    // Check stage registers
    input logic                     b_valid_i,
    input logic                     b_wbk_i,
    input logic                     b_bg_i,
    input hf_kind_e                 b_kind_i,
    input logic                     b_demand_i,
    input logic                     b_squash_i,
    input logic     [HF_HOST_W-1:0] b_host_i,
    input hf_desc_t                 b_desc_i,

    // Context space for the arbiter
    output logic [Cfg.NumHosts-1:0] rd_ok_o,
    output logic [Cfg.NumHosts-1:0] wr_ok_o,
    output logic                    bg_ok_o,

    // Output space
    input logic ar_ok_i,
    input logic wq_ok_i,

    // Decision
    output logic                    issue_o,
    output logic                    bg_issue_o,
    output logic                    bg_drop_o,
    input  logic                    bg_drop_room_i,
    output logic                    bg_parked_o,
    output logic [Cfg.NumHosts-1:0] pop_o,
    output logic                    use_ar_o,
    output logic                    use_wq_o,
    output logic [Cfg.NumHosts-1:0] parked_o,

    // Hosts with a command in the check or park stage, and removed heads
    output logic [Cfg.NumHosts-1:0] hold_o,
    input  logic [Cfg.NumHosts-1:0] drop_i,

    // Issue stage registers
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

    // Context retirement from the return path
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
    input logic                 cpl_sent_valid_i,
    input logic [HF_HOST_W-1:0] cpl_sent_host_i,

    // Write-back lookup
    input  logic       [    HF_WCTX_W-1:0] wbk_wctx_i,
    output logic       [HF_SUB_LINE_W-1:0] wbk_line_o,
    output hf_layout_t                     wbk_layout_o
);

  // Issue stage
  // Only the scheduler's assertions read the issue-stage valid, so it is no
  // port.
  logic c_valid;
  logic c_read;
  logic c_write;
  logic c_rmw;
  logic c_bg;
  logic [HF_HOST_W-1:0] c_host;
  hf_desc_t c_desc;
  logic [HF_RCTX_W-1:0] c_rctx;
  logic [HF_WCTX_W-1:0] c_wctx;
  hf_layout_t c_wr_layout;

  // Allocation
  logic alloc_rd;
  logic alloc_wr;
  logic alloc_bg;

  // Contexts and space
  logic [HF_RCTX_W-1:0] rd_free_idx;
  logic [HF_WCTX_W-1:0] wr_free_idx;
  logic [Cfg.NumHosts-1:0] rd_ok;
  logic [Cfg.NumHosts-1:0] wr_ok;
  logic [Cfg.NumHosts-1:0] rd_cap_ok;
  logic [Cfg.NumHosts-1:0] wr_cap_ok;
  logic bg_ok;
  logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line;
  logic [Cfg.RdCtx-1:0] rd_match;
  logic [Cfg.RdCtx-1:0] rd_lock;
  logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line;
  logic [Cfg.WrCtx-1:0] wr_match;
  logic [Cfg.WrCtx-1:0] wr_held;

  hf_sched_check #(
      .Cfg(Cfg)
  ) u_check (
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
      .rd_line_i     (rd_line),
      .rd_match_i    (rd_match),
      .rd_lock_i     (rd_lock),
      .wr_line_i     (wr_line),
      .wr_match_i    (wr_match),
      .wr_held_i     (wr_held),
      .rd_free_idx_i (rd_free_idx),
      .wr_free_idx_i (wr_free_idx),
      .rd_ok_i       (rd_ok),
      .wr_ok_i       (wr_ok),
      .rd_cap_ok_i   (rd_cap_ok),
      .wr_cap_ok_i   (wr_cap_ok),
      .ar_ok_i       (ar_ok_i),
      .wq_ok_i       (wq_ok_i),
      .bg_ok_i       (bg_ok),
      .issue_o       (issue_o),
      .bg_issue_o    (bg_issue_o),
      .bg_drop_o     (bg_drop_o),
      .bg_drop_room_i(bg_drop_room_i),
      .alloc_bg_o    (alloc_bg),
      .bg_parked_o   (bg_parked_o),
      .pop_o         (pop_o),
      .alloc_rd_o    (alloc_rd),
      .alloc_wr_o    (alloc_wr),
      .use_ar_o      (use_ar_o),
      .use_wq_o      (use_wq_o),
      .parked_o      (parked_o),
      .hold_o        (hold_o),
      .drop_i        (drop_i),
      .c_valid_o     (c_valid),
      .c_read_o      (c_read),
      .c_write_o     (c_write),
      .c_rmw_o       (c_rmw),
      .c_bg_o        (c_bg),
      .c_kind_o      (c_kind_o),
      .c_demand_o    (c_demand_o),
      .c_host_o      (c_host),
      .c_desc_o      (c_desc),
      .c_rctx_o      (c_rctx),
      .c_wctx_o      (c_wctx),
      .c_layout_o    (c_layout_o),
      .c_wr_layout_o (c_wr_layout)
  );

  hf_sched_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .rt_cfg_i               (rt_cfg_i),
      .host_open_i            (host_open_i),
      .alloc_rd_i             (alloc_rd),
      .alloc_wr_i             (alloc_wr),
      .alloc_bg_i             (alloc_bg),
      .alloc_host_i           (b_host_i),
      .rd_free_idx_o          (rd_free_idx),
      .wr_free_idx_o          (wr_free_idx),
      .rd_ok_o                (rd_ok),
      .wr_ok_o                (wr_ok),
      .rd_cap_ok_o            (rd_cap_ok),
      .wr_cap_ok_o            (wr_cap_ok),
      .bg_ok_o                (bg_ok),
      .rec_rd_i               (c_read || c_rmw),
      .rec_rd_lock_i          (c_rmw),
      .rec_wr_i               (c_write || c_rmw),
      .rec_bg_i               (c_bg),
      .rec_rctx_i             (c_rctx),
      .rec_wctx_i             (c_wctx),
      .rec_line_i             (c_desc.line),
      .rec_layout_i           (c_wr_layout),
      .rec_host_i             (c_host),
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
      .cpl_sent_valid_i       (cpl_sent_valid_i),
      .cpl_sent_host_i        (cpl_sent_host_i),
      .rd_line_o              (rd_line),
      .rd_match_o             (rd_match),
      .rd_lock_o              (rd_lock),
      .wr_line_o              (wr_line),
      .wr_match_o             (wr_match),
      .wr_held_o              (wr_held),
      .wbk_wctx_i             (wbk_wctx_i),
      .wbk_line_o             (wbk_line_o),
      .wbk_layout_o           (wbk_layout_o)
  );

  // Pass shared signals on to the other stages
  assign rd_ok_o   = rd_ok;
  assign wr_ok_o   = wr_ok;
  assign bg_ok_o   = bg_ok;
  assign c_read_o  = c_read;
  assign c_write_o = c_write;
  assign c_rmw_o   = c_rmw;
  assign c_bg_o    = c_bg;
  assign c_host_o  = c_host;
  assign c_desc_o  = c_desc;
  assign c_rctx_o  = c_rctx;
  assign c_wctx_o  = c_wctx;

endmodule
