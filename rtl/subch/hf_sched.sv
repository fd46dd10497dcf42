// Subchannel scheduler

module hf_sched
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Settings and rank state
    input hf_rt_cfg_t                    rt_cfg_i,
    input hf_rank_state_t [HF_RANKS-1:0] rank_i,

    // Host queues
    input  logic     [Cfg.NumHosts-1:0] q_push_i,
    input  hf_desc_t [Cfg.NumHosts-1:0] q_desc_i,
    output logic     [Cfg.NumHosts-1:0] q_ready_o,

    // Retiring hosts and their removed heads
    input  logic     [Cfg.NumHosts-1:0] host_retire_i,
    input  logic     [Cfg.NumHosts-1:0] host_drain_i,
    input  logic     [Cfg.NumHosts-1:0] host_open_i,
    output logic                        disc_valid_o,
    output hf_desc_t                    disc_o,
    input  logic     [Cfg.NumHosts-1:0] disc_ready_i,

    // Write buffer reads for full-line writes
    output logic                  wb_rd_req_o,
    output logic [HF_ENTRY_W-1:0] wb_rd_entry_o,
    input  logic                  wb_rd_gnt_i,
    input  logic                  wb_rd_valid_i,
    input  logic [ HF_DATA_W-1:0] wb_rd_data_i,

    // Merged write-backs
    input  logic    wbk_valid_i,
    input  hf_wbk_t wbk_i,
    output logic    wbk_ready_o,

    // Background requests
    input  logic       bg_valid_i,
    input  hf_bg_req_t bg_i,
    output logic       bg_ready_o,

    // Scrub requests dropped at a held sparing line
    output logic                     bg_drop_valid_o,
    output logic [HF_SUB_LINE_W-1:0] bg_drop_line_o,
    input  logic                     bg_drop_room_i,

    // Context records to the return path
    output logic                            rd_issue_valid_o,
    output logic        [    HF_RCTX_W-1:0] rd_issue_ctx_o,
    output hf_rd_meta_t                     rd_issue_meta_o,
    output logic                            wr_issue_valid_o,
    output logic        [    HF_WCTX_W-1:0] wr_issue_ctx_o,
    output hf_wr_meta_t                     wr_issue_meta_o,
    output logic        [HF_SUB_LINE_W-1:0] wr_issue_line_o,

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

    // AXI commands and write data
    output logic       ar_valid_o,
    output hf_axi_ax_t ar_o,
    input  logic       ar_ready_i,
    output logic       aw_valid_o,
    output hf_axi_ax_t aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output hf_axi_w_t  w_o,
    input  logic       w_ready_i,

    // Error injection
    input  logic inj_hit_i,
    output logic inj_fired_o
);

  // Queue fronts
  logic [Cfg.NumHosts-1:0][1:0] front_valid;
  hf_desc_t [Cfg.NumHosts-1:0][1:0] front;
  logic [Cfg.NumHosts-1:0] pop;
  logic [Cfg.NumHosts-1:0] hold;
  logic [Cfg.NumHosts-1:0] drop;

  // Check stage
  logic b_valid;
  logic b_wbk;
  logic b_bg;
  hf_kind_e b_kind;
  logic b_demand;
  logic b_squash;
  logic [HF_HOST_W-1:0] b_host;
  hf_desc_t b_desc;
  logic issue;
  logic alloc_rd;
  logic alloc_wr;
  logic alloc_bg;
  logic use_ar;
  logic use_wq;
  logic [Cfg.NumHosts-1:0] parked;
  logic bg_parked;
  logic bg_issue;
  logic bg_drop;
  logic bg_ok;
  logic bg_valid;
  logic bg_wait;
  logic [HF_SUB_LINE_W-1:0] bg_line;

  // Issue stage
  logic c_valid;
  logic c_read;
  logic c_write;
  logic c_rmw;
  logic c_bg;
  hf_kind_e c_kind;
  logic c_demand;
  logic [HF_HOST_W-1:0] c_host;
  hf_desc_t c_desc;
  logic [HF_RCTX_W-1:0] c_rctx;
  logic [HF_WCTX_W-1:0] c_wctx;
  hf_layout_t c_layout;
  hf_layout_t c_wr_layout;

  // Contexts and space
  logic [HF_RCTX_W-1:0] rd_free_idx;
  logic [HF_WCTX_W-1:0] wr_free_idx;
  logic [Cfg.NumHosts-1:0] rd_ok;
  logic [Cfg.NumHosts-1:0] wr_ok;
  logic [Cfg.NumHosts-1:0] rd_cap_ok;
  logic [Cfg.NumHosts-1:0] wr_cap_ok;
  logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line;
  logic [Cfg.RdCtx-1:0] rd_match;
  logic [Cfg.RdCtx-1:0] rd_lock;
  logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line;
  logic [Cfg.WrCtx-1:0] wr_match;
  logic [Cfg.WrCtx-1:0] wr_held;
  logic ar_ok;
  logic wq_ok;

  // Write-backs
  logic wbk_take;
  logic wbk_room;
  logic [HF_WCTX_W-1:0] wbk_wctx;
  logic [HF_SUB_LINE_W-1:0] wbk_line;
  hf_layout_t wbk_layout;

  hf_sched_queues #(
      .Cfg(Cfg)
  ) u_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (q_push_i),
      .desc_i       (q_desc_i),
      .ready_o      (q_ready_o),
      .pop_i        (pop),
      .front_valid_o(front_valid),
      .front_o      (front),
      .retire_i     (host_retire_i),
      .drain_i      (host_drain_i),
      .hold_i       (hold),
      .drop_o       (drop),
      .disc_valid_o (disc_valid_o),
      .disc_o       (disc_o),
      .disc_ready_i (disc_ready_i)
  );

  // Background requests exist only with the scrubber or the sparing engine
  assign bg_valid = bg_valid_i && (Cfg.ScrubEn || Cfg.SparingEn);

  hf_sched_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rt_cfg_i     (rt_cfg_i),
      .front_valid_i(front_valid),
      .front_i      (front),
      .parked_i     (parked),
      .rd_ok_i      (rd_ok),
      .wr_ok_i      (wr_ok),
      .ar_ok_i      (ar_ok),
      .wq_ok_i      (wq_ok),
      .wbk_valid_i  (wbk_valid_i),
      .wbk_room_i   (wbk_room),
      .wbk_take_o   (wbk_take),
      .bg_valid_i   (bg_valid),
      .bg_i         (bg_i),
      .bg_ready_o   (bg_ready_o),
      .bg_parked_i  (bg_parked),
      .bg_ok_i      (bg_ok),
      .bg_issue_i   (bg_issue || bg_drop),
      .bg_wait_o    (bg_wait),
      .bg_line_o    (bg_line),
      .b_issue_i    (issue),
      .b_valid_o    (b_valid),
      .b_wbk_o      (b_wbk),
      .b_bg_o       (b_bg),
      .b_kind_o     (b_kind),
      .b_demand_o   (b_demand),
      .b_squash_o   (b_squash),
      .b_host_o     (b_host),
      .b_desc_o     (b_desc)
  );

  hf_sched_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rank_i        (rank_i),
      .b_valid_i     (b_valid),
      .b_wbk_i       (b_wbk),
      .b_bg_i        (b_bg),
      .b_kind_i      (b_kind),
      .b_demand_i    (b_demand),
      .b_squash_i    (b_squash),
      .b_host_i      (b_host),
      .b_desc_i      (b_desc),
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
      .ar_ok_i       (ar_ok),
      .wq_ok_i       (wq_ok),
      .bg_ok_i       (bg_ok),
      .issue_o       (issue),
      .bg_issue_o    (bg_issue),
      .bg_drop_o     (bg_drop),
      .bg_drop_room_i(bg_drop_room_i),
      .alloc_bg_o    (alloc_bg),
      .bg_parked_o   (bg_parked),
      .pop_o         (pop),
      .alloc_rd_o    (alloc_rd),
      .alloc_wr_o    (alloc_wr),
      .use_ar_o      (use_ar),
      .use_wq_o      (use_wq),
      .parked_o      (parked),
      .hold_o        (hold),
      .drop_i        (drop),
      .c_valid_o     (c_valid),
      .c_read_o      (c_read),
      .c_write_o     (c_write),
      .c_rmw_o       (c_rmw),
      .c_bg_o        (c_bg),
      .c_kind_o      (c_kind),
      .c_demand_o    (c_demand),
      .c_host_o      (c_host),
      .c_desc_o      (c_desc),
      .c_rctx_o      (c_rctx),
      .c_wctx_o      (c_wctx),
      .c_layout_o    (c_layout),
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
      .alloc_host_i           (b_host),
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
      .wbk_wctx_i             (wbk_wctx),
      .wbk_line_o             (wbk_line),
      .wbk_layout_o           (wbk_layout)
  );

  hf_sched_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .use_ar_i     (use_ar),
      .use_wq_i     (use_wq),
      .ar_ok_o      (ar_ok),
      .wq_ok_o      (wq_ok),
      .c_read_i     (c_read),
      .c_write_i    (c_write),
      .c_rmw_i      (c_rmw),
      .c_desc_i     (c_desc),
      .c_rctx_i     (c_rctx),
      .c_wctx_i     (c_wctx),
      .c_layout_i   (c_layout),
      .wbk_take_i   (wbk_take),
      .wbk_i        (wbk_i),
      .wbk_room_o   (wbk_room),
      .wbk_wctx_o   (wbk_wctx),
      .wbk_line_i   (wbk_line),
      .wbk_layout_i (wbk_layout),
      .wb_rd_req_o  (wb_rd_req_o),
      .wb_rd_entry_o(wb_rd_entry_o),
      .wb_rd_gnt_i  (wb_rd_gnt_i),
      .wb_rd_valid_i(wb_rd_valid_i),
      .wb_rd_data_i (wb_rd_data_i),
      .ar_valid_o   (ar_valid_o),
      .ar_o         (ar_o),
      .ar_ready_i   (ar_ready_i),
      .aw_valid_o   (aw_valid_o),
      .aw_o         (aw_o),
      .aw_ready_i   (aw_ready_i),
      .w_valid_o    (w_valid_o),
      .w_o          (w_o),
      .w_ready_i    (w_ready_i),
      .inj_hit_i    (inj_hit_i),
      .inj_i        (rt_cfg_i.inj),
      .inj_fired_o  (inj_fired_o)
  );

  assign wbk_ready_o = wbk_room;

  // Hand context records to the return path
  always_comb begin
    rd_issue_valid_o       = c_read || c_rmw;
    rd_issue_ctx_o         = c_rctx;
    rd_issue_meta_o        = '0;
    rd_issue_meta_o.kind   = c_bg ? c_kind : c_rmw ? HF_KIND_RMW : HF_KIND_HOST;
    rd_issue_meta_o.demand = c_bg && c_demand;
    rd_issue_meta_o.host   = c_host;
    rd_issue_meta_o.tag    = c_desc.tag;
    rd_issue_meta_o.gen    = c_desc.gen;
    rd_issue_meta_o.entry  = c_desc.entry;
    rd_issue_meta_o.wctx   = c_rmw ? c_wctx : '0;
    rd_issue_meta_o.poison = c_desc.poison;
    rd_issue_meta_o.layout = c_layout;
    rd_issue_meta_o.line   = c_desc.line;

    wr_issue_valid_o       = c_write || c_rmw;
    wr_issue_ctx_o         = c_wctx;
    wr_issue_meta_o.kind   = c_bg ? c_kind : c_rmw ? HF_KIND_RMW : HF_KIND_HOST;
    wr_issue_meta_o.host   = c_host;
    wr_issue_meta_o.tag    = c_desc.tag;
    wr_issue_meta_o.gen    = c_desc.gen;
    wr_issue_meta_o.entry  = c_desc.entry;
  end

  assign wr_issue_line_o = c_desc.line;
  assign bg_drop_valid_o = bg_drop;
  assign bg_drop_line_o  = b_desc.line;

`ifndef SYNTHESIS
  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_push_check
    a_push_host :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        q_push_i[host] |-> q_desc_i[host].host == HF_HOST_W'(host));
  end

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({c_read, c_write, c_rmw}));
  a_issue_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_valid |-> rd_issue_valid_o || wr_issue_valid_o);
  if (!(Cfg.ScrubEn || Cfg.SparingEn)) begin : gen_bg_off
    a_bg_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bg_valid_i);
  end
  a_bg_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_bg |-> c_rmw && c_kind inside {HF_KIND_SCRUB, HF_KIND_SPARE});
  a_demand_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_issue_valid_o && rd_issue_meta_o.demand |-> rd_issue_meta_o.kind == HF_KIND_SCRUB);

  // Bounded progress of a background request. While it waits no new
  // command issues on its line, so only contexts that matched when it parked
  // hold it. Once none of them matches any more, it issues within
  // BgIssueBound cycles counted while AR space and the reserve allow it.
  localparam int unsigned BgIssueBound = 16;
  logic bg_line_busy;
  logic [7:0] bg_stall_q;

  always_comb begin
    bg_line_busy = 1'b0;
    for (int unsigned ctx = 0; ctx < Cfg.RdCtx; ctx++) begin
      if (rd_match[ctx] && rd_line[ctx] == bg_line) bg_line_busy = 1'b1;
    end
    for (int unsigned ctx = 0; ctx < Cfg.WrCtx; ctx++) begin
      if (wr_match[ctx] && wr_line[ctx] == bg_line) bg_line_busy = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bg_stall_q <= '0;
    else if (!bg_wait || bg_issue || bg_drop) bg_stall_q <= '0;
    else if (!bg_line_busy && ar_ok && bg_ok && bg_stall_q != '1) bg_stall_q <= bg_stall_q + 8'd1;
  end

  a_bg_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bg_stall_q) < BgIssueBound);

  a_wbk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wbk_valid_i && !wbk_ready_o |=> wbk_valid_i && $stable(
      wbk_i
  ));
`endif

endmodule
