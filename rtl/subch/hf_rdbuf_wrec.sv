// Write records and B path

module hf_rdbuf_wrec
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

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

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumWctx = Cfg.WrCtx;
  localparam int unsigned BgDepth = Cfg.WrCtxRsv;
  localparam int unsigned BgCountW = $clog2(BgDepth + 1);
  localparam int unsigned RecW = $bits(hf_wr_meta_t) + HF_SUB_LINE_W;

  // B capture and write records
  logic b_valid_q;
  logic [HF_WCTX_W-1:0] b_wctx_q;
  logic b_err_q;
  logic [RecW-1:0] b_word;
  hf_wr_meta_t b_rec;
  logic b_to_host;
  logic b_bg;
  logic [HF_SUB_LINE_W-1:0] b_line;

  // Write contexts of scrub and sparing, freed in idle cycles
  logic bg_free_push;
  logic bg_free_pop;
  logic bg_free_full;
  logic bg_free_empty;
  logic [HF_WCTX_W-1:0] bg_free_head;

  // Lock releases of skipped write-backs and unlocked sparing lines
  logic unlock_valid_q;
  logic [HF_WCTX_W-1:0] unlock_wctx_q;
  logic skip_take;
  logic bg_rel_push;
  logic [HF_WCTX_W-1:0] bg_rel_wctx;
  logic bg_rel_pop;
  logic bg_rel_full;
  logic bg_rel_empty;
  logic [HF_WCTX_W-1:0] bg_rel_head;
  logic bg_done_valid_q;
  hf_bg_done_t bg_done_q;

  // Fill levels are checked by the queues themselves
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BgCountW-1:0] bg_free_count;
  logic [BgCountW-1:0] bg_rel_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_ready_o = 1'b1;

  // Keep record and line of every write context for the B path
  hf_ram_1r1w #(
      .Depth     (NumWctx),
      .Width     (RecW),
      .ForceMacro(1'b1)
  ) u_rec_ram (
      .clk_i  (clk_i),
      .we_i   (wr_issue_valid_i),
      .waddr_i(wr_issue_ctx_i),
      .wdata_i({wr_issue_meta_i, wr_issue_line_i}),
      .wmask_i('1),
      .re_i   (b_valid_i),
      .raddr_i(b_i.id[HF_WCTX_W-1:0]),
      .rdata_o(b_word)
  );

  assign b_rec  = hf_wr_meta_t'(b_word[RecW-1:HF_SUB_LINE_W]);
  assign b_line = b_word[HF_SUB_LINE_W-1:0];

  // Capture B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_valid_q <= 1'b0;
    else b_valid_q <= b_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      b_wctx_q <= b_i.id[HF_WCTX_W-1:0];
      b_err_q  <= b_i.resp != HF_AXI_OKAY;
    end
  end

  // Queue the completion or the background free
  // A sparing line keeps its lock after B until the engine releases it
  assign b_to_host = b_rec.kind inside {HF_KIND_HOST, HF_KIND_RMW};
  assign b_bg = !b_to_host;
  assign cpl_valid_o = b_valid_q && b_to_host;
  assign cpl_host_o = b_rec.host;
  assign cpl_o.tag = b_rec.tag;
  assign cpl_o.gen = b_rec.gen;
  assign cpl_o.entry = b_rec.entry;
  assign cpl_o.mem_err = b_err_q;
  assign bg_free_push = b_valid_q && b_rec.kind == HF_KIND_SCRUB;

  assign wctx_unmatch_valid_o = b_valid_q && b_rec.kind != HF_KIND_SPARE;
  assign wctx_unmatch_id_o = b_wctx_q;
  assign wctx_held_valid_o = b_valid_q && b_rec.kind == HF_KIND_SPARE;
  assign wctx_held_id_o = b_wctx_q;
  assign done_valid_o = b_valid_q && b_to_host;
  assign wr_err_valid_o = b_valid_q && b_to_host && b_err_q;
  assign wr_err_host_o = b_rec.host;
  assign done_entry_o = b_rec.entry;
  assign done_host_o = b_rec.host;

  hf_fifo #(
      .T    (logic [HF_WCTX_W-1:0]),
      .Depth(BgDepth)
  ) u_bg_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (bg_free_push),
      .push_data_i(b_wctx_q),
      .full_o     (bg_free_full),
      .pop_i      (bg_free_pop),
      .pop_data_o (bg_free_head),
      .empty_o    (bg_free_empty),
      .count_o    (bg_free_count)
  );

  // Release a lock on the second unmatch port, an unlock before a skipped write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unlock_valid_q <= 1'b0;
    else unlock_valid_q <= bg_unlock_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (bg_unlock_valid_i) unlock_wctx_q <= bg_unlock_wctx_i;
  end

  assign skip_ready_o = !unlock_valid_q && !(b_valid_q && b_bg);
  assign skip_take = skip_valid_i && skip_ready_o;
  assign bg_rel_push = unlock_valid_q || skip_take;
  assign bg_rel_wctx = unlock_valid_q ? unlock_wctx_q : skip_i.wctx;

  assign wctx_bg_unmatch_valid_o = bg_rel_push;
  assign wctx_bg_unmatch_id_o = bg_rel_wctx;

  hf_fifo #(
      .T    (logic [HF_WCTX_W-1:0]),
      .Depth(BgDepth)
  ) u_bg_rel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (bg_rel_push),
      .push_data_i(bg_rel_wctx),
      .full_o     (bg_rel_full),
      .pop_i      (bg_rel_pop),
      .pop_data_o (bg_rel_head),
      .empty_o    (bg_rel_empty),
      .count_o    (bg_rel_count)
  );

  // Report each background sequence once, at its B or at its skipped write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bg_done_valid_q <= 1'b0;
    else bg_done_valid_q <= (b_valid_q && b_bg) || skip_take;
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q && b_bg) begin
      bg_done_q.kind    <= b_rec.kind;
      bg_done_q.line    <= b_line;
      bg_done_q.wctx    <= b_wctx_q;
      bg_done_q.written <= 1'b1;
      bg_done_q.err     <= b_err_q;
    end else if (skip_take) begin
      bg_done_q <= skip_i;
    end
  end

  assign bg_done_valid_o = bg_done_valid_q;
  assign bg_done_o = bg_done_q;

  // Free a host write context at its B, background contexts in idle cycles
  // The completion carries its own record, so a host that takes no responses
  // holds no write context once its writes have landed.
  assign bg_free_pop = !cpl_valid_o && !bg_free_empty;
  assign bg_rel_pop = !cpl_valid_o && bg_free_empty && !bg_rel_empty;
  assign wctx_free_valid_o = cpl_valid_o || !bg_free_empty || !bg_rel_empty;
  assign wctx_free_id_o = cpl_valid_o ? b_wctx_q : !bg_free_empty ? bg_free_head : bg_rel_head;

`ifndef SYNTHESIS
  // Context lifetimes, kept for the assertions only
  logic [NumWctx-1:0] wctx_busy_q;
  logic [NumWctx-1:0] wctx_done_q;
  logic [NumWctx-1:0] wctx_host_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wctx_busy_q <= '0;
      wctx_done_q <= '0;
      wctx_host_q <= '0;
    end else begin
      if (wr_issue_valid_i) begin
        wctx_busy_q[wr_issue_ctx_i] <= 1'b1;
        wctx_host_q[wr_issue_ctx_i] <= wr_issue_meta_i.kind inside {HF_KIND_HOST, HF_KIND_RMW};
      end
      if (b_valid_q) wctx_done_q[b_wctx_q] <= 1'b1;
      if (skip_take) wctx_done_q[skip_i.wctx] <= 1'b1;
      if (wctx_free_valid_o) begin
        wctx_busy_q[wctx_free_id_o] <= 1'b0;
        wctx_done_q[wctx_free_id_o] <= 1'b0;
      end
    end
  end

  // Background sequences: open from issue to their completion, and sparing
  // lines locked from B to their unlock
  logic [NumWctx-1:0] bg_open_q;
  logic [NumWctx-1:0] spare_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_open_q    <= '0;
      spare_held_q <= '0;
    end else begin
      if (wr_issue_valid_i && wr_issue_meta_i.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE}) begin
        bg_open_q[wr_issue_ctx_i] <= 1'b1;
      end
      if (bg_done_valid_q) bg_open_q[bg_done_q.wctx] <= 1'b0;
      if (b_valid_q && b_rec.kind == HF_KIND_SPARE) spare_held_q[b_wctx_q] <= 1'b1;
      if (unlock_valid_q) spare_held_q[unlock_wctx_q] <= 1'b0;
    end
  end

  a_bg_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bg_done_valid_o |-> bg_open_q[bg_done_o.wctx]);
  a_bg_done_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bg_done_valid_o |-> bg_done_o.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE} &&
                                       (bg_done_o.written || bg_done_o.kind == HF_KIND_SCRUB));
  a_unlock_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   unlock_valid_q |-> spare_held_q[unlock_wctx_q] && wctx_busy_q[unlock_wctx_q]);
  a_skip_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_take |-> skip_i.kind == HF_KIND_SCRUB && !skip_i.written &&
                                 bg_open_q[skip_i.wctx] && !wctx_done_q[skip_i.wctx]);
  a_skip_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_valid_i && !skip_ready_o |=> skip_valid_i && $stable(
      skip_i
  ));

  initial begin
    assert (BgDepth > 0)
    else $fatal(1, "hf_rdbuf_wrec needs WrCtxRsv above 0");
    assert (NumWctx == (1 << HF_WCTX_W))
    else $fatal(1, "hf_rdbuf_wrec needs WrCtx == 2**HF_WCTX_W");
  end

  // AXI identifiers name live contexts
  a_b_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> b_i.id[HF_AXI_ID_W-1:HF_WCTX_W] == '0);
  a_b_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> wctx_busy_q[b_i.id[HF_WCTX_W-1:0]] &&
                                 !wctx_done_q[b_i.id[HF_WCTX_W-1:0]]);
  a_wr_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_issue_valid_i |-> !wctx_busy_q[wr_issue_ctx_i]);
  a_wctx_free_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wctx_free_valid_o |-> wctx_busy_q[wctx_free_id_o] &&
                                         (wctx_done_q[wctx_free_id_o] ||
                                          (b_valid_q && b_wctx_q == wctx_free_id_o)));
  a_host_free_at_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_q && b_to_host |-> wctx_free_valid_o && wctx_free_id_o == b_wctx_q);
  a_idle_free_bg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wctx_free_valid_o && !(b_valid_q && b_to_host) |-> !wctx_host_q[wctx_free_id_o]);

  // Queues never overflow because of the context caps
  a_bg_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_free_push |-> !bg_free_full);
  a_bg_rel_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_rel_push |-> !bg_rel_full);
  a_cpl_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_q && b_to_host |-> 32'(b_rec.host) < NumHosts);
`endif

endmodule
