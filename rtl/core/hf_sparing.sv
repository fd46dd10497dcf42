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

    // Only the sparing settings are used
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
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                     stopped_o,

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
  localparam int unsigned RetryW = HF_SPARE_RETRY_W;
  // One bit above a rank line, so that the end of a whole rank can be named
  localparam int unsigned CountW = HF_RANK_LINE_W + 1;
  localparam logic [CountW-1:0] WholeRank = CountW'(1) << HF_RANK_LINE_W;

  typedef enum logic [3:0] {
    SlotFree,
    SlotIssued,
    SlotOkay,
    SlotRetry,
    SlotFailed,
    SlotRevert,
    SlotReverting,
    SlotRelease,
    SlotLost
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
  logic [RetryW-1:0] retry_limit_q;
  logic start;
  logic pass_done;
  logic finish;
  logic [RankIdxW-1:0] start_idx;
  logic [HF_DEV_W-1:0] start_dev;
  logic [CountW-1:0] start_mark;
  logic [CountW-1:0] start_end;

  // Stopped pass: no new lines once a line has used up its retries, and the lines above
  // the watermark go back to the degraded layout once the watermark reaches it
  logic stop_q;
  logic unwind_q;
  logic [CountW-1:0] stop_line_q;
  logic [SlotW-1:0] stop_offset;
  logic give_up;
  logic revert_give_up;
  logic unwind_start;
  logic stop_done;

  // Restarts of stopped ranks
  logic [NumRanks-1:0] stopped_q;
  logic [NumRanks-1:0] restart_pend_q;
  logic [NumRanks-1:0][HF_DEV_W-1:0] rank_dev_q;
  logic restart_valid;
  logic [RankSelW-1:0] restart_idx;
  logic restart_take;
  logic new_take;

  // Lines in flight, indexed by the low bits of the rank line
  slot_e [InFlight-1:0] slot_q;
  logic [InFlight-1:0][HF_WCTX_W-1:0] slot_wctx_q;
  logic [InFlight-1:0][RetryW-1:0] slot_retries_q;
  logic [InFlight-1:0][SlotW-1:0] slot_offset;
  logic [InFlight-1:0] issue_vec;
  logic [InFlight-1:0] release_vec;
  logic [InFlight-1:0] slot_busy;
  logic issue_valid;
  logic [SlotW-1:0] issue_slot;
  logic [CountW-1:0] issue_line;
  logic issue_revert;
  logic release_valid;
  logic [SlotW-1:0] release_slot;
  logic [CountW-1:0] release_line;
  logic release_lost;
  logic [SlotW-1:0] mark_slot;
  logic [SlotW-1:0] next_slot;

  // Request register
  logic req_valid_q;
  logic req_revert_q;
  logic [HF_RANK_LINE_W-1:0] req_line_q;
  logic req_ready;
  logic req_take;
  logic req_free;
  logic load_issue;
  logic load_new;

  // Completions of the active subchannel
  logic done_valid;
  hf_bg_done_t done;
  logic [SlotW-1:0] done_slot;
  logic done_err;
  logic done_reverted;
  logic done_unlock;
  logic advance;
  logic release_unlock;

  // Unlocks, two stages so that the watermark is seen a cycle before the unlock
  unlock_t unlock1_q;
  unlock_t unlock2_q;
  unlock_t unlock_d;

  // Per-rank results
  logic [NumRanks-1:0][HF_RANK_LINE_W-1:0] rank_mark_q;
  logic [NumRanks-1:0] rank_spared_q;

  assign rank_idx  = {subch_q, rank_q};
  assign mark_slot = mark_q[SlotW-1:0];
  assign next_slot = next_q[SlotW-1:0];

  // Pick a rank to restart
  /* verilator lint_off PINCONNECTEMPTY */
  hf_ffs #(
      .W(NumRanks)
  ) u_restart_ffs (
      .in_i    (restart_pend_q),
      .valid_o (restart_valid),
      .idx_o   (restart_idx),
      .onehot_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Accept a start while idle and enabled, restarts first
  assign restart_take = !active_q && rt_cfg_i.spare_en && restart_valid;
  assign spare_ready_o = !active_q && rt_cfg_i.spare_en && !restart_valid;
  assign new_take = spare_valid_i && spare_ready_o;
  assign start = restart_take || new_take;
  assign start_idx = restart_take ? RankIdxW'(restart_idx) : {spare_i.subch, spare_i.rank};
  assign start_dev = restart_take ? rank_dev_q[restart_idx] : spare_i.dev;

  // A spared rank continues from its end, a partial one from its watermark
  assign start_mark = rank_spared_q[RankSelW'(start_idx)] ? WholeRank : {1'b0, rank_mark_q[start_idx]};
  // The limit names the last line, so all ones ends at the whole rank
  assign start_end = {1'b0, rt_cfg_i.spare_limit} + CountW'(1);

  // Pick the completion of the active subchannel
  assign done_valid = active_q && done_valid_i[SubchSelW'(subch_q)];
  assign done = done_i[subch_q];
  assign done_slot = done.line[SlotW-1:0];
  assign done_err = done_valid && done.err;
  assign done_reverted = done_valid && !done.err && slot_q[done_slot] == SlotReverting;
  assign done_unlock = done_err || done_reverted;

  // Classify the slots by their distance above the watermark
  assign stop_offset = SlotW'(stop_line_q - mark_q);

  for (genvar i = 0; i < InFlight; i++) begin : g_slot_vec
    assign slot_offset[i] = SlotW'(i) - mark_slot;
    // Retry only below the stop line, where the watermark can still get to
    assign issue_vec[i] = (slot_q[i] == SlotRetry && (!stop_q || slot_offset[i] < stop_offset)) ||
                          slot_q[i] == SlotRevert;
    assign release_vec[i] = slot_q[i] inside {SlotRelease, SlotLost};
    assign slot_busy[i] = slot_q[i] != SlotFree;
  end

  // Issue retries and reverts ahead of new lines, in any order
  /* verilator lint_off PINCONNECTEMPTY */
  hf_ffs #(
      .W(InFlight)
  ) u_issue_ffs (
      .in_i    (issue_vec),
      .valid_o (issue_valid),
      .idx_o   (issue_slot),
      .onehot_o()
  );

  hf_ffs #(
      .W(InFlight)
  ) u_release_ffs (
      .in_i    (release_vec),
      .valid_o (release_valid),
      .idx_o   (release_slot),
      .onehot_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Line of a slot in the window, which lies between the watermark and the next line
  always_comb begin
    issue_line = {mark_q[CountW-1:SlotW], issue_slot};
    if (issue_slot < mark_slot) issue_line = issue_line + CountW'(InFlight);
    release_line = {mark_q[CountW-1:SlotW], release_slot};
    if (release_slot < mark_slot) release_line = release_line + CountW'(InFlight);
  end
  assign issue_revert = slot_q[issue_slot] == SlotRevert;

  // Load the request register when it is empty or taken
  assign req_ready = bg_ready_i[SubchSelW'(subch_q)];
  assign req_take = req_valid_q && req_ready;
  assign req_free = !req_valid_q || req_take;
  assign load_issue = active_q && req_free && issue_valid;
  assign load_new = active_q && req_free && !issue_valid && !stop_q && next_q < end_q &&
                    occ_q < OccW'(InFlight);

  // Give up on a line at its last retry
  assign give_up = done_err && slot_q[done_slot] == SlotIssued &&
                   slot_retries_q[done_slot] >= retry_limit_q;

  // Give up on a revert at its last retry, and report its line as lost when its lock goes
  assign revert_give_up = done_err && slot_q[done_slot] == SlotReverting &&
                          slot_retries_q[done_slot] >= retry_limit_q;

  // Pass the watermark over an OKAY line unless a completion needs the unlock stage
  assign advance = active_q && !unwind_q && occ_q != '0 && slot_q[mark_slot] == SlotOkay &&
                   !done_unlock;
  assign release_unlock = release_valid && !done_unlock && !advance;
  assign release_lost = release_unlock && slot_q[release_slot] == SlotLost;
  assign pass_done = active_q && !stop_q && mark_q >= end_q;

  // Unwind once the watermark stands on the line given up, and stop when every lock is gone
  assign unwind_start = stop_q && !unwind_q && slot_q[mark_slot] == SlotFailed;
  assign stop_done = unwind_q && !(|slot_busy) && !req_valid_q && !unlock1_q.valid &&
                     !unlock2_q.valid;
  assign finish = pass_done || stop_done;

  always_comb begin
    unlock_d = '0;
    if (done_unlock) begin
      unlock_d.valid = 1'b1;
      unlock_d.subch = subch_q;
      unlock_d.rank  = rank_q;
      // A finished revert frees the lock of the sparing write, and keeps its own lock a
      // little longer. A failed one frees its own.
      unlock_d.wctx  = done_err ? done.wctx : slot_wctx_q[done_slot];
      unlock_d.line  = done.line[HF_RANK_LINE_W-1:0];
    end else if (advance) begin
      unlock_d.valid = 1'b1;
      unlock_d.okay  = 1'b1;
      unlock_d.subch = subch_q;
      unlock_d.rank  = rank_q;
      unlock_d.wctx  = slot_wctx_q[mark_slot];
      unlock_d.line  = mark_q[HF_RANK_LINE_W-1:0];
    end else if (release_unlock) begin
      unlock_d.valid = 1'b1;
      unlock_d.subch = subch_q;
      unlock_d.rank  = rank_q;
      unlock_d.wctx  = slot_wctx_q[release_slot];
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
      subch_q  <= start_idx[RankIdxW-1:HF_RANK_W];
      rank_q   <= start_idx[HF_RANK_W-1:0];
      dev_q    <= start_dev;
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

  // Retry limit and stop of the active rank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_limit_q <= '0;
      stop_q        <= 1'b0;
      unwind_q      <= 1'b0;
      stop_line_q   <= '0;
    end else if (start) begin
      retry_limit_q <= rt_cfg_i.spare_retry;
      stop_q        <= 1'b0;
      unwind_q      <= 1'b0;
    end else begin
      // Stop at the lowest line given up
      if (give_up) begin
        stop_q <= 1'b1;
        if (!stop_q || {1'b0, done.line[HF_RANK_LINE_W-1:0]} < stop_line_q) begin
          stop_line_q <= {1'b0, done.line[HF_RANK_LINE_W-1:0]};
        end
      end
      if (unwind_start) unwind_q <= 1'b1;
      if (stop_done) begin
        stop_q   <= 1'b0;
        unwind_q <= 1'b0;
      end
    end
  end

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= '{default: SlotFree};
      slot_wctx_q    <= '0;
      slot_retries_q <= '0;
    end else begin
      // Lines above the watermark of a stopped pass end degraded: written back in the spared
      // layout they are written again, otherwise they are dropped
      if (unwind_q) begin
        for (int unsigned i = 0; i < InFlight; i++) begin
          if (slot_q[i] == SlotOkay) begin
            slot_q[i]         <= SlotRevert;
            slot_retries_q[i] <= '0;
          end
          if (slot_q[i] inside {SlotRetry, SlotFailed}) slot_q[i] <= SlotFree;
        end
      end

      if (load_issue) slot_q[issue_slot] <= issue_revert ? SlotReverting : SlotIssued;
      if (load_new) begin
        slot_q[next_slot]         <= SlotIssued;
        slot_retries_q[next_slot] <= '0;
      end

      // Count the errors of sparing writes and reverts alike
      if (done_valid) begin
        if (slot_q[done_slot] == SlotReverting) begin
          if (!done.err) begin
            slot_q[done_slot]      <= SlotRelease;
            slot_wctx_q[done_slot] <= done.wctx;
          end else if (revert_give_up) begin
            slot_q[done_slot] <= SlotLost;
          end else begin
            slot_q[done_slot]         <= SlotRevert;
            slot_retries_q[done_slot] <= slot_retries_q[done_slot] + RetryW'(1);
          end
        end else if (done.err) begin
          slot_q[done_slot] <= give_up ? SlotFailed : SlotRetry;
          if (!give_up) slot_retries_q[done_slot] <= slot_retries_q[done_slot] + RetryW'(1);
        end else begin
          slot_q[done_slot]      <= SlotOkay;
          slot_wctx_q[done_slot] <= done.wctx;
        end
      end

      if (advance) slot_q[mark_slot] <= SlotFree;
      if (release_unlock) slot_q[release_slot] <= SlotFree;
    end
  end

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_revert_q <= 1'b0;
      req_line_q   <= '0;
    end else if (req_free) begin
      req_valid_q <= load_issue || load_new;
      if (load_issue) begin
        req_line_q   <= issue_line[HF_RANK_LINE_W-1:0];
        req_revert_q <= issue_revert;
      end else if (load_new) begin
        req_line_q   <= next_q[HF_RANK_LINE_W-1:0];
        req_revert_q <= 1'b0;
      end
    end
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_port
    assign bg_valid_o[s]     = req_valid_q && subch_q == HF_SUBCH_W'(s);
    assign bg_o[s].kind      = HF_KIND_SPARE;
    assign bg_o[s].demand    = 1'b0;
    assign bg_o[s].line      = {rank_q, req_line_q};
    assign bg_o[s].revert    = req_revert_q;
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
      if (pass_done && end_q == WholeRank) rank_spared_q[RankSelW'(rank_idx)] <= 1'b1;
    end
  end

  // Stopped ranks, their restart requests and failed devices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q      <= '0;
      restart_pend_q <= '0;
      rank_dev_q     <= '0;
    end else begin
      if (rt_cfg_i.spare_restart) restart_pend_q <= restart_pend_q | stopped_q;
      if (start) begin
        stopped_q[RankSelW'(start_idx)]      <= 1'b0;
        restart_pend_q[RankSelW'(start_idx)] <= 1'b0;
        rank_dev_q[RankSelW'(start_idx)]     <= start_dev;
      end
      if (stop_done) stopped_q[RankSelW'(rank_idx)] <= 1'b1;
    end
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_rank
    for (genvar r = 0; r < HF_RANKS; r++) begin : g_r
      localparam int unsigned Idx = s * HF_RANKS + r;
      assign spared_o[s][r]    = rank_spared_q[Idx];
      assign watermark_o[s][r] = rank_mark_q[Idx];
      assign busy_o[s][r]      = active_q && rank_idx == RankIdxW'(Idx);
      assign stopped_o[s][r]   = stopped_q[Idx];
    end
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_o       <= '0;
    end else begin
      event_valid_o <= done_err || release_lost || finish;
      event_o.subch <= subch_q;
      event_o.rank  <= rank_q;
      event_o.dev   <= dev_q;
      event_o.hosts <= '0;
      if (done_err) begin
        event_o.kind <= HF_EV_SPARE_ERR;
        event_o.info <= done.line;
      end else if (release_lost) begin
        event_o.kind <= HF_EV_SPARE_LOST;
        event_o.info <= HF_EVENT_INFO_W'({rank_q, release_line[HF_RANK_LINE_W-1:0]});
      end else begin
        event_o.kind <= stop_done ? HF_EV_SPARE_STOP : HF_EV_SPARE_DONE;
        event_o.info <= HF_EVENT_INFO_W'(mark_q);
      end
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
    a_slot_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] != SlotFree |-> active_q && CountW'(slot_offset[i]) < window);
    // Only lines above the watermark of a stopped pass are written back degraded
    a_revert_above_mark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] inside {SlotRevert, SlotReverting, SlotRelease, SlotLost} |->
        stop_q && unwind_q && slot_offset[i] != '0);
  end

  // The watermark passes only a line whose write-back B came back OKAY
  a_mark_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> slot_q[mark_slot] == SlotOkay && !done_unlock);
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
      done_valid |-> slot_q[done_slot] inside {SlotIssued, SlotReverting} && done.written &&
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {done_err, release_lost, pass_done, stop_done}
  ));

  // Sparing writes and reverts are retried at most SPARE_RETRY times
  for (genvar i = 0; i < InFlight; i++) begin : g_retry_assert
    a_spare_retries :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] inside {SlotIssued, SlotRetry} |-> slot_retries_q[i] <= retry_limit_q);
    a_revert_retries :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] inside {SlotRevert, SlotReverting} |-> slot_retries_q[i] <= retry_limit_q);
  end

  // A revert given up frees its own lock at once, and the lock of its sparing write with
  // the lost event
  a_give_up_unlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      revert_give_up |-> unlock_d.valid && !unlock_d.okay && unlock_d.wctx == done.wctx);
  a_lost_unlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_lost |->
      unlock_d.valid && !unlock_d.okay && unlock_d.wctx == slot_wctx_q[release_slot]);
  a_lost_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_lost |=> slot_q[$past(release_slot)] == SlotFree);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !active_q && !req_valid_q);
  a_finish_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_done |-> occ_q == '0 && !req_valid_q && !issue_valid && !(|slot_busy));

  // A stopped pass takes no new line, and its watermark stays at or below the line given up
  a_stop_no_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> !load_new && !pass_done);
  a_stop_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> mark_q <= stop_line_q);
  a_unwind_at_stop_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unwind_q |-> stop_q && mark_q == stop_line_q && slot_q[mark_slot] inside {SlotFailed, SlotFree});
  a_stop_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_done |-> !(|slot_busy) && !unlock_d.valid && !unlock1_q.valid && !unlock2_q.valid);
  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_take |-> stopped_q[restart_idx] && !new_take);

  // An OKAY line keeps its write context until the watermark passes it. With more lines in
  // flight than reserved contexts, the lines above a failed watermark line can hold the whole
  // reserve, and its retry then never gets a context. The same bound leaves a context free
  // for each revert of a stopped pass, whose line it gave up holds none.
  initial begin
    assert (Cfg.SpareInFlight <= Cfg.WrCtxRsv)
    else $fatal(1, "hf_sparing needs SpareInFlight <= WrCtxRsv");
  end
`endif

endmodule
