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
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                        spared_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][   HF_RANK_LINE_W-1:0] watermark_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][HF_SPARE_WINDOW_W-1:0] window_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                        busy_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                        stopped_o,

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

  // A published line has a free slot and its window bit set
  typedef enum logic [1:0] {
    SlotFree,
    SlotIssued,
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
  logic [RetryW-1:0] retry_limit_q;
  logic start;
  logic pass_done;
  logic finish;
  logic [RankIdxW-1:0] start_idx;
  logic [HF_DEV_W-1:0] start_dev;
  logic [CountW-1:0] start_mark;
  logic [CountW-1:0] start_end;

  // Stopped pass: no new line and no retry once a line has used up its retries
  logic stop_q;
  logic [HF_RANK_LINE_W-1:0] stop_line_q;
  logic give_up;
  logic stopping;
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
  logic [InFlight-1:0][RetryW-1:0] slot_retries_q;
  logic [InFlight-1:0] retry_vec;
  logic [InFlight-1:0] issued_vec;
  logic retry_valid;
  logic [SlotW-1:0] retry_slot;
  logic [CountW-1:0] retry_line;
  logic [SlotW-1:0] mark_slot;
  logic [SlotW-1:0] next_slot;
  logic [InFlight-1:0] window;

  // Request register
  logic req_valid_q;
  logic [HF_RANK_LINE_W-1:0] req_line_q;
  logic req_ready;
  logic req_take;
  logic req_free;
  logic room;
  logic load_retry;
  logic load_new;
  logic load_skip;

  // Completions of the active subchannel
  logic done_valid;
  hf_bg_done_t done;
  logic [SlotW-1:0] done_slot;
  logic done_err;
  logic done_okay;
  logic advance;

  // Unlocks, two stages so that a window bit is seen a cycle before the unlock
  unlock_t unlock1_q;
  unlock_t unlock2_q;
  unlock_t unlock_d;

  // Per-rank results
  logic [NumRanks-1:0][HF_RANK_LINE_W-1:0] rank_mark_q;
  logic [NumRanks-1:0][InFlight-1:0] rank_window_q;
  logic [NumRanks-1:0] rank_spared_q;

  assign rank_idx  = {subch_q, rank_q};
  assign mark_slot = mark_q[SlotW-1:0];
  assign next_slot = next_q[SlotW-1:0];
  assign window    = rank_window_q[RankSelW'(rank_idx)];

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
  assign done_okay = done_valid && !done.err;

  // Give up on a line at its last try, which stops the pass
  assign give_up = done_err && !stop_q && slot_retries_q[done_slot] >= retry_limit_q;
  assign stopping = stop_q || give_up;

  for (genvar i = 0; i < InFlight; i++) begin : g_slot_vec
    assign retry_vec[i]  = slot_q[i] == SlotRetry;
    assign issued_vec[i] = slot_q[i] == SlotIssued;
  end

  // Issue retries ahead of new lines, in any order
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

  // Line of a slot in the window, which lies between the watermark and the next line
  always_comb begin
    retry_line = {mark_q[CountW-1:SlotW], retry_slot};
    if (retry_slot < mark_slot) retry_line = retry_line + CountW'(InFlight);
  end

  // Load the request register when it is empty or taken
  assign req_ready = bg_ready_i[SubchSelW'(subch_q)];
  assign req_take = req_valid_q && req_ready;
  assign req_free = !req_valid_q || req_take;
  assign room = active_q && !stopping && next_q < end_q && occ_q < OccW'(InFlight);
  assign load_retry = active_q && !stopping && req_free && retry_valid;
  assign load_new = room && req_free && !retry_valid && !window[next_slot];

  // Take a line that an earlier pass published as completed, with no read
  assign load_skip = room && window[next_slot];

  // Pass the watermark over a published line
  assign advance = active_q && occ_q != '0 && window[mark_slot];
  assign pass_done = active_q && !stop_q && mark_q >= end_q;

  // Stop once every issued line has completed, its lock is released and the watermark has
  // stepped over the published lines at its bottom
  assign stop_done = stop_q && !(|issued_vec) && !req_valid_q && !unlock1_q.valid &&
                     !unlock2_q.valid && !advance;
  assign finish = pass_done || stop_done;

  // Release the lock of every completion, two cycles after its window bit is set
  always_comb begin
    unlock_d = '0;
    if (done_valid) begin
      unlock_d.valid = 1'b1;
      unlock_d.okay  = !done.err;
      unlock_d.subch = subch_q;
      unlock_d.rank  = rank_q;
      unlock_d.wctx  = done.wctx;
      unlock_d.line  = done.line[HF_RANK_LINE_W-1:0];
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
      if (load_new || load_skip) next_q <= next_q + CountW'(1);
      if (advance) mark_q <= mark_q + CountW'(1);
      occ_q <= occ_q + OccW'(load_new || load_skip) - OccW'(advance);
    end
  end

  // Retry limit and stop of the active rank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_limit_q <= '0;
      stop_q        <= 1'b0;
      stop_line_q   <= '0;
    end else if (start) begin
      retry_limit_q <= rt_cfg_i.spare_retry;
      stop_q        <= 1'b0;
    end else begin
      if (give_up) begin
        stop_q      <= 1'b1;
        stop_line_q <= done.line[HF_RANK_LINE_W-1:0];
      end
      if (stop_done) stop_q <= 1'b0;
    end
  end

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= '{default: SlotFree};
      slot_retries_q <= '0;
    end else if (stop_done) begin
      // Lines still waiting for a retry stay degraded
      slot_q <= '{default: SlotFree};
    end else begin
      if (load_retry) slot_q[retry_slot] <= SlotIssued;
      if (load_new) begin
        slot_q[next_slot]         <= SlotIssued;
        slot_retries_q[next_slot] <= '0;
      end

      // Publish an OKAY line, retry a failed one unless the pass stops
      if (done_valid) begin
        if (done.err && !stopping) begin
          slot_q[done_slot]         <= SlotRetry;
          slot_retries_q[done_slot] <= slot_retries_q[done_slot] + RetryW'(1);
        end else begin
          slot_q[done_slot] <= SlotFree;
        end
      end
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

  // Watermark, window and spared flag of every rank
  // The window never shifts: a published line sets its own bit, and the watermark clears
  // only the bit of the line it steps over.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_mark_q   <= '0;
      rank_window_q <= '0;
      rank_spared_q <= '0;
    end else begin
      if (done_okay) rank_window_q[RankSelW'(rank_idx)][done_slot] <= 1'b1;
      // Saturate at the last line, and set the spared flag in the same step, because the
      // saturated watermark no longer covers the last line once its window bit is cleared
      if (advance) begin
        rank_window_q[RankSelW'(rank_idx)][mark_slot] <= 1'b0;
        if (mark_q + CountW'(1) == WholeRank) begin
          rank_mark_q[rank_idx] <= '1;
          rank_spared_q[RankSelW'(rank_idx)] <= 1'b1;
        end else begin
          rank_mark_q[rank_idx] <= mark_q[HF_RANK_LINE_W-1:0] + HF_RANK_LINE_W'(1);
        end
      end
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
      assign window_o[s][r]    = HF_SPARE_WINDOW_W'(rank_window_q[Idx]);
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
      event_valid_o <= done_err || finish;
      event_o.subch <= subch_q;
      event_o.rank  <= rank_q;
      event_o.dev   <= dev_q;
      event_o.hosts <= '0;
      if (done_err) begin
        event_o.kind <= HF_EV_SPARE_ERR;
        event_o.info <= done.line;
      end else if (stop_done) begin
        event_o.kind <= HF_EV_SPARE_STOP;
        event_o.info <= HF_EVENT_INFO_W'(stop_line_q);
      end else begin
        event_o.kind <= HF_EV_SPARE_DONE;
        event_o.info <= HF_EVENT_INFO_W'(mark_q);
      end
    end
  end

`ifndef SYNTHESIS
  // Window of lines in flight, and the line of each slot
  logic [CountW-1:0] span;
  logic [InFlight-1:0][CountW-1:0] slot_line;
  logic [InFlight-1:0][SlotW-1:0] slot_offset;
  assign span = next_q - mark_q;

  // Watermark that a start of the running rank would take
  logic [CountW-1:0] rank_start_mark;
  assign rank_start_mark = rank_spared_q[RankSelW'(rank_idx)] ? WholeRank :
                           {1'b0, rank_mark_q[rank_idx]};

  // Published lines whose lock is still held in the first unlock stage
  logic [InFlight-1:0] held1;
  for (genvar i = 0; i < InFlight; i++) begin : g_slot_line
    assign slot_offset[i] = SlotW'(i) - mark_slot;
    assign slot_line[i] = mark_q + CountW'(slot_offset[i]);
    assign held1[i] = unlock1_q.valid && unlock1_q.okay && unlock1_q.line[SlotW-1:0] == SlotW'(i);
  end

  a_in_flight_power_of_two :
  assert property (@(posedge clk_i) InFlight >= 2 && (InFlight & (InFlight - 1)) == 0);
  a_window_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> mark_q <= next_q && span == CountW'(occ_q) && occ_q <= OccW'(InFlight));

  // Lines in flight are distinct: each slot of the window holds one line and a new line
  // only takes a free slot with a clear window bit
  a_new_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_new |-> slot_q[next_slot] == SlotFree && !window[next_slot]);
  a_skip_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_skip |-> slot_q[next_slot] == SlotFree);
  for (genvar i = 0; i < InFlight; i++) begin : g_slot_assert
    a_slot_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] != SlotFree |-> active_q && CountW'(slot_offset[i]) < span);
    // A published line of the active pass is never in flight again
    a_published_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active_q && window[i] |-> slot_q[i] == SlotFree);
    // A window bit is set only for a line whose lock is held, and the lock goes no earlier
    // than the cycle after the bit is visible
    a_bit_set_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && $past(
        active_q
    ) && window[i] && !$past(
        window[i]
    ) |-> held1[i]);
    a_unlock_after_bit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlock2_q.valid && unlock2_q.okay && unlock2_q.subch == subch_q &&
        unlock2_q.rank == rank_q && SlotW'(unlock2_q.line) == SlotW'(i) |-> $past(
        window[i]
    ) && (window[i] || rank_mark_q[rank_idx] > unlock2_q.line || &rank_mark_q[rank_idx]));
    // A failed write-back leaves its line degraded up to and in its unlock
    a_unlock_failed_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlock2_q.valid && !unlock2_q.okay && unlock2_q.subch == subch_q &&
        unlock2_q.rank == rank_q && SlotW'(unlock2_q.line) == SlotW'(i) |-> !$past(
        window[i]
    ) && !window[i]);
    // A published line stays published until the watermark passes it
    a_bit_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && $past(
        active_q
    ) && $past(
        window[i]
    ) && !window[i] |-> $past(
        advance
    ) && $past(
        mark_slot
    ) == SlotW'(i));
  end

  // The watermark passes only a published line, one line at a time
  a_mark_published :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> window[mark_slot] && slot_q[mark_slot] == SlotFree);
  a_mark_moves_by_one :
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
      done_valid |-> slot_q[done_slot] == SlotIssued && !window[done_slot] && done.written &&
      done.kind == HF_KIND_SPARE && done.line[HF_SUB_LINE_W-1-:HF_RANK_W] == rank_q &&
      {1'b0, done.line[HF_RANK_LINE_W-1:0]} == slot_line[done_slot]);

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
      {done_err, pass_done, stop_done}
  ));

  // Sparing writes are tried at most SPARE_RETRY + 1 times
  for (genvar i = 0; i < InFlight; i++) begin : g_retry_assert
    a_spare_retries :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] != SlotFree |-> slot_retries_q[i] <= retry_limit_q);
  end

  // The running pass starts from its rank's watermark and keeps it in step
  a_active_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> mark_q == rank_start_mark);
  a_next_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> next_q <= end_q || next_q == mark_q);

  // The request register holds the line of an issued slot
  a_request_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q |-> slot_q[req_line_q[SlotW-1:0]] == SlotIssued &&
      {1'b0, req_line_q} == slot_line[req_line_q[SlotW-1:0]]);

  // An idle engine holds no line, request or lock
  a_idle_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_q |-> !(|issued_vec) && !retry_valid && !req_valid_q && !unlock1_q.valid &&
      !unlock2_q.valid);
  a_stop_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> active_q);
  a_restart_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (restart_pend_q & ~stopped_q) == '0 && !(active_q && stopped_q[RankSelW'(rank_idx)]));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !active_q && !req_valid_q);
  a_finish_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_done |-> occ_q == '0 && !req_valid_q && !retry_valid && !(|issued_vec));
  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_take |-> stopped_q[restart_idx] && !new_take);

  // A stopping pass issues nothing, and its watermark stays at or below the line given up
  a_stop_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_q |-> !load_new && !load_retry && !load_skip && !pass_done);
  a_stop_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> mark_q <= {1'b0, stop_line_q});
  a_stop_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_done |-> !(|issued_vec) && !unlock_d.valid && !unlock1_q.valid && !unlock2_q.valid &&
      !window[mark_slot]);

  // A rank that is not running keeps its watermark and window until it starts again
  for (genvar k = 0; k < NumRanks; k++) begin : g_rank_assert
    a_idle_rank_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(active_q && rank_idx == RankIdxW'(k)) |=> $stable(
        rank_mark_q[k]
    ) && $stable(
        rank_window_q[k]
    ));
  end
`endif

endmodule
