// Subchannel slice

module hf_subch
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and rank state
    input hf_rt_cfg_t                    rt_cfg_i,
    input hf_rank_state_t [HF_RANKS-1:0] rank_i,

    // Host queues
    input  logic     [Cfg.NumHosts-1:0] q_push_i,
    input  hf_desc_t [Cfg.NumHosts-1:0] q_desc_i,
    output logic     [Cfg.NumHosts-1:0] q_ready_o,

    // Hosts retiring their work, in port reset or fatal
    input logic [Cfg.NumHosts-1:0] host_retire_i,
    input logic [Cfg.NumHosts-1:0] host_drain_i,

    // Hosts open to the response switch, for the context share
    input logic [Cfg.NumHosts-1:0] host_open_i,

    // Write buffer port
    output logic [          1:0]                 wb_rd_req_o,
    output logic [          1:0][HF_ENTRY_W-1:0] wb_rd_entry_o,
    input  logic [          1:0]                 wb_rd_gnt_i,
    input  logic                                 wb_rd_valid_i,
    input  logic                                 wb_rd_src_i,
    input  logic [HF_DATA_W-1:0]                 wb_rd_data_i,
    input  logic [HF_MASK_W-1:0]                 wb_rd_mask_i,

    // Memory access complete
    output logic [1:0]                 done_valid_o,
    output logic [1:0][HF_ENTRY_W-1:0] done_entry_o,
    output logic [1:0][ HF_HOST_W-1:0] done_host_o,

    // Entries of heads removed unissued from retiring hosts' queues
    output logic                  drop_valid_o,
    output logic [HF_ENTRY_W-1:0] drop_entry_o,
    output logic [ HF_HOST_W-1:0] drop_host_o,

    // Response switch
    output logic        [Cfg.NumHosts-1:0] sw_req_o,
    input  logic                           sw_gnt_valid_i,
    input  logic        [   HF_HOST_W-1:0] sw_gnt_host_i,
    output logic                           sw_rsp_valid_o,
    output hf_int_rsp_t                    sw_rsp_o,

    // AXI
    output logic       axi_aw_valid_o,
    output hf_axi_ax_t axi_aw_o,
    input  logic       axi_aw_ready_i,
    output logic       axi_w_valid_o,
    output hf_axi_w_t  axi_w_o,
    input  logic       axi_w_ready_i,
    input  logic       axi_b_valid_i,
    input  hf_axi_b_t  axi_b_i,
    output logic       axi_b_ready_o,
    output logic       axi_ar_valid_o,
    output hf_axi_ax_t axi_ar_o,
    input  logic       axi_ar_ready_i,
    input  logic       axi_r_valid_i,
    input  hf_axi_r_t  axi_r_i,
    output logic       axi_r_ready_o,

    // Corrected, uncorrectable and AXI error lines
    output logic                         rec_valid_o,
    output hf_corr_rec_t                 rec_o,
    output logic                         wr_err_valid_o,
    output logic         [HF_HOST_W-1:0] wr_err_host_o,

    // Error injection aimed at this subchannel
    input  logic inj_hit_i,
    output logic inj_fired_o,

    // Background sequences of the scrubber and the sparing engine
    input  logic                        bg_valid_i,
    input  hf_bg_req_t                  bg_i,
    output logic                        bg_ready_o,
    output logic                        bg_done_valid_o,
    output hf_bg_done_t                 bg_done_o,
    input  logic                        bg_unlock_valid_i,
    input  logic        [HF_WCTX_W-1:0] bg_unlock_wctx_i
);

  localparam int unsigned SrcSched = 0;
  localparam int unsigned SrcMerge = 1;

  logic rd_issue_valid;
  logic [HF_RCTX_W-1:0] rd_issue_ctx;
  hf_rd_meta_t rd_issue_meta;
  logic wr_issue_valid;
  logic [HF_WCTX_W-1:0] wr_issue_ctx;
  hf_wr_meta_t wr_issue_meta;
  logic [HF_SUB_LINE_W-1:0] wr_issue_line;

  logic rctx_unmatch_valid;
  logic [HF_RCTX_W-1:0] rctx_unmatch_id;
  logic rctx_free_valid;
  logic [HF_RCTX_W-1:0] rctx_free_id;
  logic wctx_unmatch_valid;
  logic [HF_WCTX_W-1:0] wctx_unmatch_id;
  logic wctx_bg_unmatch_valid;
  logic [HF_WCTX_W-1:0] wctx_bg_unmatch_id;
  logic wctx_held_valid;
  logic [HF_WCTX_W-1:0] wctx_held_id;

  // Background completions from the return buffer and scrubs dropped by the scheduler
  logic buf_done_valid;
  hf_bg_done_t buf_done;
  logic drop_valid;
  logic [HF_SUB_LINE_W-1:0] drop_line;
  logic drop_pending_q;
  logic [HF_SUB_LINE_W-1:0] drop_line_q;
  logic wctx_free_valid;
  logic [HF_WCTX_W-1:0] wctx_free_id;
  logic cpl_sent_valid;
  logic [HF_HOST_W-1:0] cpl_sent_host;

  logic rmw_valid;
  hf_rmw_item_t rmw_item;
  logic rmw_failed_only;
  logic rmw_ready;
  logic skip_valid;
  hf_bg_done_t skip;
  logic skip_ready;
  logic wbk_valid;
  hf_wbk_t wbk;
  logic wbk_ready;

  logic disc_valid;
  hf_desc_t disc;
  logic [Cfg.NumHosts-1:0] disc_ready;

  // Split write buffer returns by source
  logic sched_wb_valid;
  logic merge_wb_valid;

  assign sched_wb_valid = wb_rd_valid_i && (wb_rd_src_i == 1'(SrcSched));
  assign merge_wb_valid = wb_rd_valid_i && (wb_rd_src_i == 1'(SrcMerge));

  hf_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .rt_cfg_i               (rt_cfg_i),
      .rank_i                 (rank_i),
      .q_push_i               (q_push_i),
      .q_desc_i               (q_desc_i),
      .q_ready_o              (q_ready_o),
      .host_retire_i          (host_retire_i),
      .host_drain_i           (host_drain_i),
      .host_open_i            (host_open_i),
      .disc_valid_o           (disc_valid),
      .disc_o                 (disc),
      .disc_ready_i           (disc_ready),
      .wb_rd_req_o            (wb_rd_req_o[SrcSched]),
      .wb_rd_entry_o          (wb_rd_entry_o[SrcSched]),
      .wb_rd_gnt_i            (wb_rd_gnt_i[SrcSched]),
      .wb_rd_valid_i          (sched_wb_valid),
      .wb_rd_data_i           (wb_rd_data_i),
      .wbk_valid_i            (wbk_valid),
      .wbk_i                  (wbk),
      .wbk_ready_o            (wbk_ready),
      .bg_valid_i             (bg_valid_i),
      .bg_i                   (bg_i),
      .bg_ready_o             (bg_ready_o),
      .bg_drop_valid_o        (drop_valid),
      .bg_drop_line_o         (drop_line),
      .bg_drop_room_i         (!drop_pending_q),
      .rd_issue_valid_o       (rd_issue_valid),
      .rd_issue_ctx_o         (rd_issue_ctx),
      .rd_issue_meta_o        (rd_issue_meta),
      .wr_issue_valid_o       (wr_issue_valid),
      .wr_issue_ctx_o         (wr_issue_ctx),
      .wr_issue_meta_o        (wr_issue_meta),
      .wr_issue_line_o        (wr_issue_line),
      .rctx_unmatch_valid_i   (rctx_unmatch_valid),
      .rctx_unmatch_id_i      (rctx_unmatch_id),
      .rctx_free_valid_i      (rctx_free_valid),
      .rctx_free_id_i         (rctx_free_id),
      .wctx_unmatch_valid_i   (wctx_unmatch_valid),
      .wctx_unmatch_id_i      (wctx_unmatch_id),
      .wctx_bg_unmatch_valid_i(wctx_bg_unmatch_valid),
      .wctx_bg_unmatch_id_i   (wctx_bg_unmatch_id),
      .wctx_held_valid_i      (wctx_held_valid),
      .wctx_held_id_i         (wctx_held_id),
      .wctx_free_valid_i      (wctx_free_valid),
      .wctx_free_id_i         (wctx_free_id),
      .cpl_sent_valid_i       (cpl_sent_valid),
      .cpl_sent_host_i        (cpl_sent_host),
      .ar_valid_o             (axi_ar_valid_o),
      .ar_o                   (axi_ar_o),
      .ar_ready_i             (axi_ar_ready_i),
      .aw_valid_o             (axi_aw_valid_o),
      .aw_o                   (axi_aw_o),
      .aw_ready_i             (axi_aw_ready_i),
      .w_valid_o              (axi_w_valid_o),
      .w_o                    (axi_w_o),
      .w_ready_i              (axi_w_ready_i),
      .inj_hit_i              (inj_hit_i),
      .inj_fired_o            (inj_fired_o)
  );

  hf_rdbuf #(
      .Cfg(Cfg)
  ) u_rdbuf (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .r_valid_i              (axi_r_valid_i),
      .r_i                    (axi_r_i),
      .r_ready_o              (axi_r_ready_o),
      .b_valid_i              (axi_b_valid_i),
      .b_i                    (axi_b_i),
      .b_ready_o              (axi_b_ready_o),
      .rd_issue_valid_i       (rd_issue_valid),
      .rd_issue_ctx_i         (rd_issue_ctx),
      .rd_issue_meta_i        (rd_issue_meta),
      .wr_issue_valid_i       (wr_issue_valid),
      .wr_issue_ctx_i         (wr_issue_ctx),
      .wr_issue_meta_i        (wr_issue_meta),
      .wr_issue_line_i        (wr_issue_line),
      .rctx_unmatch_valid_o   (rctx_unmatch_valid),
      .rctx_unmatch_id_o      (rctx_unmatch_id),
      .rctx_free_valid_o      (rctx_free_valid),
      .rctx_free_id_o         (rctx_free_id),
      .wctx_unmatch_valid_o   (wctx_unmatch_valid),
      .wctx_unmatch_id_o      (wctx_unmatch_id),
      .wctx_bg_unmatch_valid_o(wctx_bg_unmatch_valid),
      .wctx_bg_unmatch_id_o   (wctx_bg_unmatch_id),
      .wctx_held_valid_o      (wctx_held_valid),
      .wctx_held_id_o         (wctx_held_id),
      .wctx_free_valid_o      (wctx_free_valid),
      .wctx_free_id_o         (wctx_free_id),
      .cpl_sent_valid_o       (cpl_sent_valid),
      .cpl_sent_host_o        (cpl_sent_host),
      .done_valid_o           (done_valid_o),
      .done_entry_o           (done_entry_o),
      .done_host_o            (done_host_o),
      .disc_valid_i           (disc_valid),
      .disc_i                 (disc),
      .disc_ready_o           (disc_ready),
      .host_retire_i          (host_retire_i),
      .drop_valid_o           (drop_valid_o),
      .drop_entry_o           (drop_entry_o),
      .drop_host_o            (drop_host_o),
      .sw_req_o               (sw_req_o),
      .sw_gnt_valid_i         (sw_gnt_valid_i),
      .sw_gnt_host_i          (sw_gnt_host_i),
      .sw_rsp_valid_o         (sw_rsp_valid_o),
      .sw_rsp_o               (sw_rsp_o),
      .rmw_valid_o            (rmw_valid),
      .rmw_o                  (rmw_item),
      .rmw_failed_only_o      (rmw_failed_only),
      .rmw_ready_i            (rmw_ready),
      .skip_valid_i           (skip_valid),
      .skip_i                 (skip),
      .skip_ready_o           (skip_ready),
      .bg_unlock_valid_i      (bg_unlock_valid_i),
      .bg_unlock_wctx_i       (bg_unlock_wctx_i),
      .bg_done_valid_o        (buf_done_valid),
      .bg_done_o              (buf_done),
      .rec_valid_o            (rec_valid_o),
      .rec_o                  (rec_o),
      .wr_err_valid_o         (wr_err_valid_o),
      .wr_err_host_o          (wr_err_host_o)
  );

  hf_rmw #(
      .Cfg(Cfg)
  ) u_rmw (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (rmw_valid),
      .in_i            (rmw_item),
      .in_failed_only_i(rmw_failed_only),
      .in_ready_o      (rmw_ready),
      .wb_rd_req_o     (wb_rd_req_o[SrcMerge]),
      .wb_rd_entry_o   (wb_rd_entry_o[SrcMerge]),
      .wb_rd_gnt_i     (wb_rd_gnt_i[SrcMerge]),
      .wb_rd_valid_i   (merge_wb_valid),
      .wb_rd_data_i    (wb_rd_data_i),
      .wb_rd_mask_i    (wb_rd_mask_i),
      .wbk_valid_o     (wbk_valid),
      .wbk_o           (wbk),
      .wbk_ready_i     (wbk_ready),
      .skip_valid_o    (skip_valid),
      .skip_o          (skip),
      .skip_ready_i    (skip_ready)
  );

  // Report a dropped scrub in a cycle without a completion from the return buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_pending_q <= 1'b0;
    else if (drop_valid) drop_pending_q <= 1'b1;
    else if (!buf_done_valid) drop_pending_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (drop_valid) drop_line_q <= drop_line;
  end

  always_comb begin
    bg_done_valid_o = buf_done_valid || drop_pending_q;
    bg_done_o       = buf_done;
    if (!buf_done_valid) begin
      bg_done_o         = '0;
      bg_done_o.kind    = HF_KIND_SCRUB;
      bg_done_o.line    = drop_line_q;
      bg_done_o.written = 1'b0;
      bg_done_o.err     = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Background sequences as seen at the ports and at AXI. A background
  // sequence is open from its issue to its B, or to its skipped write-back,
  // and a sparing line stays locked from its B to its unlock.
  logic [Cfg.WrCtx-1:0] mon_bg_q;
  logic [Cfg.WrCtx-1:0] mon_open_q;
  logic [Cfg.WrCtx-1:0] mon_held_q;
  logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] mon_line_q;
  hf_kind_e mon_kind_q[Cfg.WrCtx];
  logic [HF_WCTX_W:0] mon_bg_count_q;
  logic mon_bg_issue;
  logic mon_aw_host;
  logic mon_b_bg;
  logic [HF_WCTX_W-1:0] mon_aw_id;
  logic [HF_WCTX_W-1:0] mon_b_id;
  logic mon_issue_open_host;
  logic mon_aw_in_bg;
  logic mon_access_held;

  assign mon_bg_issue = wr_issue_valid && wr_issue_meta.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE};
  assign mon_aw_id = axi_aw_o.id[HF_WCTX_W-1:0];
  assign mon_b_id = axi_b_i.id[HF_WCTX_W-1:0];
  assign mon_aw_host = axi_aw_valid_o && axi_aw_ready_i && !mon_bg_q[mon_aw_id];
  assign mon_b_bg = axi_b_valid_i && mon_bg_q[mon_b_id];

  always_comb begin
    mon_issue_open_host = 1'b0;
    mon_aw_in_bg = 1'b0;
    mon_access_held = 1'b0;
    for (int unsigned ctx = 0; ctx < Cfg.WrCtx; ctx++) begin
      if (mon_bg_issue && mon_open_q[ctx] && !mon_bg_q[ctx] && mon_line_q[ctx] == wr_issue_line) begin
        mon_issue_open_host = 1'b1;
      end
      if (mon_aw_host && mon_open_q[ctx] && mon_bg_q[ctx] &&
          mon_line_q[ctx] == axi_aw_o.addr[HF_AXI_ADDR_W-1:6]) begin
        mon_aw_in_bg = 1'b1;
      end
      if (mon_held_q[ctx] && ((axi_aw_valid_o && axi_aw_ready_i &&
                               mon_line_q[ctx] == axi_aw_o.addr[HF_AXI_ADDR_W-1:6]) ||
                              (axi_ar_valid_o && axi_ar_ready_i &&
                               mon_line_q[ctx] == axi_ar_o.addr[HF_AXI_ADDR_W-1:6]))) begin
        mon_access_held = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_bg_q       <= '0;
      mon_open_q     <= '0;
      mon_held_q     <= '0;
      mon_bg_count_q <= '0;
    end else begin
      if (wr_issue_valid) begin
        mon_bg_q[wr_issue_ctx]   <= mon_bg_issue;
        mon_open_q[wr_issue_ctx] <= 1'b1;
      end
      if (axi_b_valid_i) mon_open_q[mon_b_id] <= 1'b0;
      if (skip_valid && skip_ready) mon_open_q[skip.wctx] <= 1'b0;
      if (mon_b_bg && mon_kind_q[mon_b_id] == HF_KIND_SPARE) mon_held_q[mon_b_id] <= 1'b1;
      if (bg_unlock_valid_i) mon_held_q[bg_unlock_wctx_i] <= 1'b0;
      mon_bg_count_q <= mon_bg_count_q + (HF_WCTX_W + 1)'(bg_valid_i && bg_ready_o) -
                        (HF_WCTX_W + 1)'(bg_done_valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_issue_valid) mon_line_q[wr_issue_ctx] <= wr_issue_line;
  end

  // Keep the kind recorded for a write context at its issue
  always_ff @(posedge clk_i) begin
    if (wr_issue_valid) mon_kind_q[wr_issue_ctx] <= wr_issue_meta.kind;
  end

  // A background read never starts while a host write to its line is open
  a_bg_after_host_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mon_issue_open_host);

  // No host write reaches AXI between a background read and its write-back,
  // so a landed host write is never overwritten by an older line
  a_bg_no_host_write_between :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mon_aw_in_bg);

  // A sparing line keeps its lock from its B until the engine releases it
  a_spare_lock_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mon_access_held);

  // Every taken background request completes exactly once
  a_bg_done_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bg_done_valid_o |-> mon_bg_count_q != '0 || (bg_valid_i && bg_ready_o));
  a_bg_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mon_bg_count_q) <= Cfg.WrCtxRsv + 1);
  a_bg_unlock_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bg_unlock_valid_i |-> mon_held_q[bg_unlock_wctx_i]);

  // Tracker entries from their queue push to their end: the done mark of a
  // host read at its check, of a write or merge at its B, or the drop of a
  // removed head. The read of a merge keeps its entry for the write data.
  localparam int unsigned NumEntries = 1 << HF_ENTRY_W;
  logic [NumEntries-1:0] mon_entry_q;
  logic [HF_HOST_W-1:0] mon_entry_host_q[NumEntries];
  logic mon_push_clash;

  always_comb begin
    mon_push_clash = 1'b0;
    for (int unsigned first = 0; first < Cfg.NumHosts; first++) begin
      for (int unsigned second = first + 1; second < Cfg.NumHosts; second++) begin
        if (q_push_i[first] && q_push_i[second] &&
            q_desc_i[first].entry == q_desc_i[second].entry) begin
          mon_push_clash = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_entry_q <= '0;
    end else begin
      if (done_valid_o[0]) mon_entry_q[done_entry_o[0]] <= 1'b0;
      if (done_valid_o[1]) mon_entry_q[done_entry_o[1]] <= 1'b0;
      if (drop_valid_o) mon_entry_q[drop_entry_o] <= 1'b0;
      for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
        if (q_push_i[host]) mon_entry_q[q_desc_i[host].entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (q_push_i[host]) mon_entry_host_q[q_desc_i[host].entry] <= q_desc_i[host].host;
    end
  end

  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_entry_push_check
    a_entry_push_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        q_push_i[host] |-> !mon_entry_q[q_desc_i[host].entry]);
  end

  a_entry_push_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mon_push_clash);
  a_entry_done_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o[0] |-> mon_entry_q[done_entry_o[0]] &&
                          mon_entry_host_q[done_entry_o[0]] == done_host_o[0]);
  a_entry_done_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o[1] |-> mon_entry_q[done_entry_o[1]] &&
                          mon_entry_host_q[done_entry_o[1]] == done_host_o[1]);
  a_entry_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_valid_o |-> mon_entry_q[drop_entry_o] &&
                       mon_entry_host_q[drop_entry_o] == drop_host_o);
  a_entry_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(done_valid_o[0] && done_valid_o[1] && done_entry_o[0] == done_entry_o[1]) &&
      !(done_valid_o[0] && drop_valid_o && done_entry_o[0] == drop_entry_o) &&
      !(done_valid_o[1] && drop_valid_o && done_entry_o[1] == drop_entry_o));
`endif

endmodule
