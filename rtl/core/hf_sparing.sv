// Sparing engine

module hf_sparing
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only spare_en and spare_limit are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_rt_cfg_t rt_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Start from the error manager
    input  logic          spare_valid_i,
    input  hf_spare_req_t spare_i,
    output logic          spare_ready_o,

    // Background ports of the subchannels
    output logic        [Cfg.NumSubch-1:0]                bg_valid_o,
    output hf_bg_req_t  [Cfg.NumSubch-1:0]                bg_o,
    input  logic        [Cfg.NumSubch-1:0]                bg_ready_i,
    input  logic        [Cfg.NumSubch-1:0]                done_valid_i,
    input  hf_bg_done_t [Cfg.NumSubch-1:0]                done_i,
    output logic        [Cfg.NumSubch-1:0]                unlock_valid_o,
    output logic        [Cfg.NumSubch-1:0][HF_WCTX_W-1:0] unlock_wctx_o,

    // Rank state
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                     spared_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][HF_RANK_LINE_W-1:0] watermark_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                     busy_o,

    // Events to the error manager
    output logic      event_valid_o,
    output hf_event_t event_o
);

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned InFlight = Cfg.SpareInFlight;
  localparam int unsigned SlotW = (InFlight > 1) ? $clog2(InFlight) : 1;
  localparam int unsigned OccW = $clog2(InFlight + 1);
  localparam int unsigned NumRanks = NumSubch * HF_RANKS;
  localparam int unsigned RankIdxW = HF_SUBCH_W + HF_RANK_W;
  localparam int unsigned RankSelW = $clog2(NumRanks);
  localparam int unsigned SubchSelW = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  // One bit above a rank line, so that the end of a whole rank can be named
  localparam int unsigned CountW = HF_RANK_LINE_W + 1;
  localparam logic [CountW-1:0] WholeRank = CountW'(1) << HF_RANK_LINE_W;

  typedef enum logic [1:0] {
    SlotFree,
    SlotIssued,
    SlotOkay,
    SlotRetry
  } slot_e;

  // Unlock pipeline stage
  typedef struct packed {
    logic                      valid;
    logic                      okay;
    logic [HF_SUBCH_W-1:0]     subch;
    logic [HF_RANK_W-1:0]      rank;
    logic [HF_WCTX_W-1:0]      wctx;
    logic [HF_RANK_LINE_W-1:0] line;
  } unlock_t;

  // Active rank
  logic active_q;
  logic [HF_SUBCH_W-1:0] subch_q;
  logic [HF_RANK_W-1:0] rank_q;
  logic [HF_DEV_W-1:0] dev_q;
  logic [RankIdxW-1:0] rank_idx;
  logic [CountW-1:0] end_q;
  logic [CountW-1:0] next_q;
  logic [CountW-1:0] mark_q;
  logic [OccW-1:0] occ_q;
  logic start;
  logic finish;
  logic [RankIdxW-1:0] start_idx;
  logic [CountW-1:0] start_mark;
  logic [CountW-1:0] start_end;

  // Lines in flight, indexed by the low bits of the rank line
  slot_e [InFlight-1:0] slot_q;
  logic [InFlight-1:0][HF_WCTX_W-1:0] slot_wctx_q;
  logic [InFlight-1:0] retry_vec;
  logic retry_valid;
  logic [SlotW-1:0] retry_slot;
  logic [CountW-1:0] retry_line;
  logic [SlotW-1:0] mark_slot;
  logic [SlotW-1:0] next_slot;

  // Request register
  logic req_valid_q;
  logic [HF_RANK_LINE_W-1:0] req_line_q;
  logic req_ready;
  logic req_take;
  logic req_free;
  logic load_retry;
  logic load_new;

  // Completions of the active subchannel
  logic done_valid;
  hf_bg_done_t done;
  logic [SlotW-1:0] done_slot;
  logic done_err;
  logic advance;

  // Unlocks, two stages so that the watermark is seen a cycle before the unlock
  unlock_t unlock1_q;
  unlock_t unlock2_q;
  unlock_t unlock_d;

  // Per-rank results
  logic [NumRanks-1:0][HF_RANK_LINE_W-1:0] rank_mark_q;
  logic [NumRanks-1:0] rank_spared_q;

  assign rank_idx = {subch_q, rank_q};
  assign mark_slot = mark_q[SlotW-1:0];
  assign next_slot = next_q[SlotW-1:0];

  // Accept a start while idle and enabled
  assign spare_ready_o = !active_q && rt_cfg_i.spare_en;
  assign start = spare_valid_i && spare_ready_o;
  assign start_idx = {spare_i.subch, spare_i.rank};

  // A spared rank continues from its end, a partial one from its watermark
  assign start_mark = rank_spared_q[RankSelW'(start_idx)] ? WholeRank : {1'b0, rank_mark_q[start_idx]};
  // The limit names the last line, so all ones ends at the whole rank
  assign start_end = {1'b0, rt_cfg_i.spare_limit} + CountW'(1);

  // Pick the completion of the active subchannel
  assign done_valid = active_q && done_valid_i[SubchSelW'(subch_q)];
  assign done = done_i[subch_q];
  assign done_slot = done.line[SlotW-1:0];
  assign done_err = done_valid && done.err;

  // Retry errored lines first, oldest slot first is not needed for progress
  for (genvar i = 0; i < InFlight; i++) begin : g_retry
    assign retry_vec[i] = slot_q[i] == SlotRetry;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hf_ffs #(
      .W(InFlight)
  ) u_retry_ffs (
      .in_i    (retry_vec),
      .valid_o (retry_valid),
      .idx_o   (retry_slot),
      .onehot_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Line of a retried slot, which lies between the watermark and the next line
  always_comb begin
    retry_line = {mark_q[CountW-1:SlotW], retry_slot};
    if (retry_slot < mark_slot) retry_line = retry_line + CountW'(InFlight);
  end

  // Load the request register when it is empty or taken
  assign req_ready = bg_ready_i[SubchSelW'(subch_q)];
  assign req_take = req_valid_q && req_ready;
  assign req_free = !req_valid_q || req_take;
  assign load_retry = active_q && req_free && retry_valid;
  assign load_new = active_q && req_free && !retry_valid && next_q < end_q &&
                    occ_q < OccW'(InFlight);

  // Pass the watermark over an OKAY line unless an error unlock needs the stage
  assign advance = active_q && occ_q != '0 && slot_q[mark_slot] == SlotOkay && !done_err;
  assign finish = active_q && mark_q >= end_q;

  always_comb begin
    unlock_d = '0;
    if (done_err) begin
      unlock_d.valid = 1'b1;
      unlock_d.subch = subch_q;
      unlock_d.rank  = rank_q;
      unlock_d.wctx  = done.wctx;
      unlock_d.line  = done.line[HF_RANK_LINE_W-1:0];
    end else if (advance) begin
      unlock_d.valid = 1'b1;
      unlock_d.okay  = 1'b1;
      unlock_d.subch = subch_q;
      unlock_d.rank  = rank_q;
      unlock_d.wctx  = slot_wctx_q[mark_slot];
      unlock_d.line  = mark_q[HF_RANK_LINE_W-1:0];
    end
  end

  // Active rank and window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      subch_q  <= '0;
      rank_q   <= '0;
      dev_q    <= '0;
      end_q    <= '0;
      next_q   <= '0;
      mark_q   <= '0;
      occ_q    <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      subch_q  <= spare_i.subch;
      rank_q   <= spare_i.rank;
      dev_q    <= spare_i.dev;
      end_q    <= start_end;
      next_q   <= start_mark;
      mark_q   <= start_mark;
      occ_q    <= '0;
    end else begin
      if (finish) active_q <= 1'b0;
      if (load_new) next_q <= next_q + CountW'(1);
      if (advance) mark_q <= mark_q + CountW'(1);
      occ_q <= occ_q + OccW'(load_new) - OccW'(advance);
    end
  end

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= '{default: SlotFree};
      slot_wctx_q <= '0;
    end else begin
      if (load_retry) slot_q[retry_slot] <= SlotIssued;
      if (load_new) slot_q[next_slot] <= SlotIssued;
      if (done_valid) begin
        slot_q[done_slot] <= done.err ? SlotRetry : SlotOkay;
        slot_wctx_q[done_slot] <= done.wctx;
      end
      if (advance) slot_q[mark_slot] <= SlotFree;
    end
  end

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_line_q  <= '0;
    end else if (req_free) begin
      req_valid_q <= load_retry || load_new;
      if (load_retry) req_line_q <= retry_line[HF_RANK_LINE_W-1:0];
      else if (load_new) req_line_q <= next_q[HF_RANK_LINE_W-1:0];
    end
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_port
    assign bg_valid_o[s]     = req_valid_q && subch_q == HF_SUBCH_W'(s);
    assign bg_o[s].kind      = HF_KIND_SPARE;
    assign bg_o[s].demand    = 1'b0;
    assign bg_o[s].line      = {rank_q, req_line_q};
    assign unlock_valid_o[s] = unlock2_q.valid && unlock2_q.subch == HF_SUBCH_W'(s);
    assign unlock_wctx_o[s]  = unlock2_q.wctx;
  end

  // Unlock pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlock1_q <= '0;
      unlock2_q <= '0;
    end else begin
      unlock1_q <= unlock_d;
      unlock2_q <= unlock1_q;
    end
  end

  // Watermark and spared flag of every rank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_mark_q   <= '0;
      rank_spared_q <= '0;
    end else begin
      // Saturate at the last line, the spared flag covers the whole rank
      if (advance) begin
        rank_mark_q[rank_idx] <= (mark_q + CountW'(1) == WholeRank) ? '1 :
                                 mark_q[HF_RANK_LINE_W-1:0] + HF_RANK_LINE_W'(1);
      end
      if (finish && end_q == WholeRank) rank_spared_q[RankSelW'(rank_idx)] <= 1'b1;
    end
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_rank
    for (genvar r = 0; r < HF_RANKS; r++) begin : g_r
      localparam int unsigned Idx = s * HF_RANKS + r;
      assign spared_o[s][r]    = rank_spared_q[Idx];
      assign watermark_o[s][r] = rank_mark_q[Idx];
      assign busy_o[s][r]      = active_q && rank_idx == RankIdxW'(Idx);
    end
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_o       <= '0;
    end else begin
      event_valid_o <= done_err || finish;
      event_o.kind  <= done_err ? HF_EV_SPARE_ERR : HF_EV_SPARE_DONE;
      event_o.subch <= subch_q;
      event_o.rank  <= rank_q;
      event_o.dev   <= dev_q;
      event_o.hosts <= '0;
      event_o.info  <= done_err ? done.line : HF_EVENT_INFO_W'(mark_q);
    end
  end

`ifndef SYNTHESIS
  // Window of lines in flight
  logic [CountW-1:0] window;
  assign window = next_q - mark_q;

  a_in_flight_power_of_two :
  assert property (@(posedge clk_i) InFlight >= 2 && (InFlight & (InFlight - 1)) == 0);
  a_window_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> mark_q <= next_q && window == CountW'(occ_q) && occ_q <= OccW'(InFlight));

  // Lines in flight are distinct: each slot of the window holds one line and a new line
  // only takes a free slot
  a_new_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_new |-> slot_q[next_slot] == SlotFree);
  for (genvar i = 0; i < InFlight; i++) begin : g_slot_assert
    logic [SlotW-1:0] offset;
    assign offset = SlotW'(i) - mark_slot;
    a_slot_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] != SlotFree |-> active_q && CountW'(offset) < window);
  end

  // The watermark passes only a line whose write-back B came back OKAY
  a_mark_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> slot_q[mark_slot] == SlotOkay && !done_err);
  a_mark_moves_by_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start |=> mark_q == $past(
      mark_q
  ) + CountW'($past(
      advance
  )));

  // Completions belong to an issued line of the active rank
  for (genvar s = 0; s < NumSubch; s++) begin : g_done_assert
    a_done_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_valid_i[s] |-> active_q && subch_q == HF_SUBCH_W'(s));
  end
  a_done_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid |-> slot_q[done_slot] == SlotIssued && done.written &&
      done.kind == HF_KIND_SPARE && done.line[HF_SUB_LINE_W-1-:HF_RANK_W] == rank_q);

  // An OKAY line is unlocked only once the watermark visible to the scheduler has passed it
  a_unlock_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unlock2_q.valid && unlock2_q.okay |->
      (rank_mark_q[{unlock2_q.subch, unlock2_q.rank}] > unlock2_q.line ||
       &rank_mark_q[{unlock2_q.subch, unlock2_q.rank}]));

  // Handshakes
  for (genvar s = 0; s < NumSubch; s++) begin : g_port_assert
    a_bg_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bg_valid_o[s] && !bg_ready_i[s] |=> bg_valid_o[s] && $stable(
        bg_o[s]
    ));
  end
  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_err && finish));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !active_q && !req_valid_q);
  a_finish_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |-> occ_q == '0 && !req_valid_q && !retry_valid);

  // An OKAY line keeps its write context until the watermark passes it. With more lines in
  // flight than reserved contexts, the lines above a failed watermark line can hold the whole
  // reserve, and its retry then never gets a context.
  initial begin
    assert (Cfg.SpareInFlight <= Cfg.WrCtxRsv)
    else $fatal(1, "hf_sparing needs SpareInFlight <= WrCtxRsv");
  end
`endif

endmodule
