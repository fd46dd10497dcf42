// Sparing layout harness

// The proof is unbounded, by k-induction at depth 3 over the invariants at the end. The
// engine has 4 lines in flight on one subchannel, two ranks in use, limits of up to 16 lines
// and retry limits of at most 1. Every rule that the proof uses is per line, per slot or per
// rank, and a pass of 16 lines wraps the 4 slots several times, so a wider window, a longer
// rank or more ranks repeat the same cases. At these limits the watermark never reaches the
// end of a whole rank, so the spared flag is left to the unit test. The cover run reaches a
// stop with a late OKAY and a restart over a published line within 12 cycles.
module hf_fv_layout
  import hf_pkg::*;
#(
    parameter  int unsigned InFlight = 4,
    parameter  int unsigned LimitW   = 4,
    localparam int unsigned EntryW   = $clog2(InFlight + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and starts
    input logic                 spare_en_i,
    input logic [   LimitW-1:0] spare_limit_i,
    input logic                 spare_retry_i,
    input logic                 spare_restart_i,
    input logic                 spare_valid_i,
    input logic [HF_RANK_W-1:0] spare_rank_i,
    input logic [ HF_DEV_W-1:0] spare_dev_i,

    // Subchannel behaviour
    input logic              bg_ready_i,
    input logic              done_pick_i,
    input logic [EntryW-1:0] done_entry_i,
    input logic              done_err_i,

    // Line watched by the proof, held from reset
    input logic [HF_RANK_W-1:0] watch_rank_i,
    input logic [     LimitW:0] watch_line_i
);

  localparam hf_cfg_t Cfg = '{
      NumHosts: 2,
      NumSubch: 1,
      IngressDepth: 4,
      RspCreditMax: 4,
      ErrRspDepth: 2,
      TrkEntries: 16,
      TrkBanks: 2,
      TrkReserved: 1,
      TrkHostMax: 8,
      HostQDepth: 3,
      RdCtx: 4,
      WrCtx: 4,
      RdCtxHostCap: 2,
      WrCtxHostCap: 2,
      RdCtxRsv: 4,
      WrCtxRsv: 4,
      PendingDepth: 1,
      CplDepth: 4,
      TimeoutPrescale: 16,
      TimeoutTicks: 15,
      EventDepth: 4,
      PoisonDepth: 4,
      SpareInFlight: InFlight,
      ScrubEn: 1'b0,
      SparingEn: 1'b1,
      ExtentMgrEn: 1'b0,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam int unsigned SlotW = $clog2(InFlight);
  localparam int unsigned Entries = 2 ** EntryW;

  // Subchannel sequence states: open from the take to the completion, held to the unlock
  typedef enum logic [1:0] {
    EntryFree,
    EntryOpen,
    EntryHeld
  } entry_e;

  hf_rt_cfg_t rt_cfg;
  hf_spare_req_t spare;
  logic spare_ready;
  logic [0:0] bg_valid;
  hf_bg_req_t [0:0] bg;
  logic [0:0] done_valid;
  hf_bg_done_t [0:0] done;
  logic [0:0] unlock_valid;
  logic [0:0][HF_WCTX_W-1:0] unlock_wctx;
  logic [0:0][HF_RANKS-1:0] spared;
  logic [0:0][HF_RANKS-1:0][HF_RANK_LINE_W-1:0] watermark;
  logic [0:0][HF_RANKS-1:0][HF_SPARE_WINDOW_W-1:0] window;
  logic [0:0][HF_RANKS-1:0] busy;
  logic [0:0][HF_RANKS-1:0] stopped;
  logic event_valid;
  hf_event_t event_rec;

  entry_e [Entries-1:0] entry_q;
  logic [Entries-1:0][SlotW-1:0] entry_slot_q;
  logic [Entries-1:0] entry_watch_q;
  logic [Entries-1:0] entry_free;
  logic [EntryW-1:0] take_entry;
  logic take;
  logic watch_taken_q;
  logic [HF_RANK_W-1:0] watch_rank_q;
  logic [LimitW:0] watch_line_q;
  logic [HF_SUB_LINE_W-1:0] watch;
  logic stored_spared_q;
  logic watch_locked;
  logic watch_release;
  logic layout_spared;
  hf_rank_state_t rank;
  logic [HF_RANK_LINE_W-1:0] rank_line;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Apply the settings
  always_comb begin
    rt_cfg = '0;
    rt_cfg.spare_en = spare_en_i;
    rt_cfg.spare_limit = HF_RANK_LINE_W'(spare_limit_i);
    rt_cfg.spare_retry = HF_SPARE_RETRY_W'(spare_retry_i);
    rt_cfg.spare_restart = spare_restart_i;
    spare = '0;
    spare.rank = spare_rank_i;
    spare.dev = spare_dev_i;
  end

  hf_sparing #(
      .Cfg(Cfg)
  ) u_sparing (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rt_cfg_i      (rt_cfg),
      .spare_valid_i (spare_valid_i),
      .spare_i       (spare),
      .spare_ready_o (spare_ready),
      .bg_valid_o    (bg_valid),
      .bg_o          (bg),
      .bg_ready_i    (bg_ready_i && (|entry_free)),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .unlock_valid_o(unlock_valid),
      .unlock_wctx_o (unlock_wctx),
      .spared_o      (spared),
      .watermark_o   (watermark),
      .window_o      (window),
      .busy_o        (busy),
      .stopped_o     (stopped),
      .event_valid_o (event_valid),
      .event_o       (event_rec)
  );

  // Take a request into a free entry, whose index is its write context
  always_comb begin
    take_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      entry_free[e] = entry_q[e] == EntryFree;
      if (entry_free[e]) take_entry = EntryW'(e);
    end
  end
  assign take = bg_valid[0] && bg_ready_i && (|entry_free);

  // Complete any open entry
  always_comb begin
    done_valid[0] = done_pick_i && entry_q[done_entry_i] == EntryOpen;
    done[0] = '0;
    done[0].kind = HF_KIND_SPARE;
    done[0].line = entry_watch_q[done_entry_i] ? watch : HF_SUB_LINE_W'(entry_slot_q[done_entry_i]);
    done[0].wctx = HF_WCTX_W'(done_entry_i);
    done[0].written = 1'b1;
    done[0].err = done_err_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= {Entries{EntryFree}};
    end else begin
      if (done_valid[0]) entry_q[done_entry_i] <= EntryHeld;
      if (unlock_valid[0]) entry_q[unlock_wctx[0][EntryW-1:0]] <= EntryFree;
      if (take) entry_q[take_entry] <= EntryOpen;
    end
  end

  // Keep the slot of each line, and whether it is the watched one. The engine takes only
  // the slot from a completion's line, and the rest of a line only reaches event records.
  always_ff @(posedge clk_i) begin
    if (take) begin
      entry_slot_q[take_entry]  <= bg[0].line[SlotW-1:0];
      entry_watch_q[take_entry] <= bg[0].line == watch;
    end
  end

  // Watch one line of the subchannel from reset on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_taken_q <= 1'b0;
      watch_rank_q  <= '0;
      watch_line_q  <= '0;
    end else if (!watch_taken_q) begin
      watch_taken_q <= 1'b1;
      watch_rank_q  <= watch_rank_i;
      watch_line_q  <= watch_line_i;
    end
  end
  assign watch = {watch_rank_q, HF_RANK_LINE_W'(watch_line_q)};

  // Record the layout the watched line was last written in. A host write uses the layout
  // read below, so only a sparing write-back answered OKAY changes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_spared_q <= 1'b0;
    end else if (watch_taken_q && done_valid[0] && !done_err_i && entry_watch_q[done_entry_i]) begin
      stored_spared_q <= 1'b1;
    end
  end

  // Lock of the watched line, and its release at the end of this cycle
  always_comb begin
    watch_locked  = 1'b0;
    watch_release = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_q[e] != EntryFree && entry_watch_q[e]) watch_locked = 1'b1;
      if (unlock_valid[0] && unlock_wctx[0][EntryW-1:0] == EntryW'(e) && entry_watch_q[e]) begin
        watch_release = 1'b1;
      end
    end
  end

  // Layout rule of the specification for a rank with a failed device
  assign rank.failed = 1'b1;
  assign rank.dev = '0;
  assign rank.spared = spared[0][watch_rank_q];
  assign rank.watermark = watermark[0][watch_rank_q];
  assign rank.window = window[0][watch_rank_q];
  assign rank_line = HF_RANK_LINE_W'(watch_line_q);
  assign layout_spared = rank.spared || rank_line < rank.watermark ||
                         (rank_line - rank.watermark < HF_RANK_LINE_W'(InFlight) &&
                          rank.window[rank_line[SlotW-1:0]]);

  // Use ranks 0 and 1, which share the engine like any pair of ranks
  always_comb begin
    assume (!spare_rank_i[1]);
    assume (!watch_rank_i[1]);
  end

  // Keep the rule of the cycle before
  logic layout_spared_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) layout_spared_q <= 1'b0;
    else layout_spared_q <= layout_spared;
  end

  // A line is read in the layout it was last written in whenever its lock is free, and the
  // rule shows that layout from the cycle before its release on. The second check compares
  // the rule of the cycle before with the stored layout, which takes in the completions of
  // that cycle, so an unlock in the cycle of the OKAY or of its window bit fails it.
  always_ff @(posedge clk_i) begin
    if (rst_ni && watch_taken_q) begin
      a_layout_stored :
      assert (!(!watch_locked || watch_release) || layout_spared == stored_spared_q);
      a_layout_early :
      assert (!(!watch_locked || watch_release) || layout_spared_q == stored_spared_q);
      a_entries_free : assert (!(bg_valid[0] && bg_ready_i) || (|entry_free));
    end
  end

  // Name the engine state that the invariants below relate
  localparam int unsigned CountW = HF_RANK_LINE_W + 1;
  localparam logic [CountW-1:0] LineBound = CountW'(1) << LimitW;
  localparam int unsigned OccW = $clog2(InFlight + 1);
  // Slot states of the engine
  localparam logic [1:0] SlotFree = 2'd0;
  localparam logic [1:0] SlotIssued = 2'd1;

  logic engine_active;
  logic [HF_RANK_W-1:0] engine_rank;
  logic [CountW-1:0] engine_mark;
  logic [CountW-1:0] engine_next;
  logic [CountW-1:0] engine_span;
  logic [InFlight-1:0] engine_window;
  logic [InFlight-1:0][SlotW-1:0] slot_offset;
  logic [InFlight-1:0][CountW-1:0] slot_line;
  logic [InFlight-1:0] slot_open;
  logic [InFlight-1:0] slot_requested;
  logic unlock1_valid;
  logic unlock2_valid;
  logic [EntryW-1:0] unlock1_entry;
  logic [EntryW-1:0] unlock2_entry;

  assign engine_active = u_sparing.active_q;
  assign engine_rank   = u_sparing.rank_q;
  assign engine_mark   = u_sparing.mark_q;
  assign engine_next   = u_sparing.next_q;
  assign engine_span   = engine_next - engine_mark;
  assign engine_window = u_sparing.rank_window_q[engine_rank];
  assign unlock1_valid = u_sparing.unlock1_q.valid;
  assign unlock2_valid = u_sparing.unlock2_q.valid;
  assign unlock1_entry = u_sparing.unlock1_q.wctx[EntryW-1:0];
  assign unlock2_entry = u_sparing.unlock2_q.wctx[EntryW-1:0];

  // Find the line of each slot, and where its request sits
  always_comb begin
    for (int i = 0; i < InFlight; i++) begin
      slot_offset[i] = SlotW'(i) - engine_mark[SlotW-1:0];
      slot_line[i] = engine_mark + CountW'(slot_offset[i]);
      slot_requested[i] = u_sparing.req_valid_q && u_sparing.req_line_q[SlotW-1:0] == SlotW'(i);
      slot_open[i] = 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (entry_q[e] == EntryOpen && entry_slot_q[e] == SlotW'(i)) slot_open[i] = 1'b1;
      end
    end
  end

  // Hold the invariants that make the proof inductive. They are proved like the assertions
  // above and constrain nothing.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Settle the harness before the first start
      h_watch_first : assert (watch_taken_q || (!engine_active && entry_q == {Entries{EntryFree}}));
      h_watch_rank : assert (!watch_rank_q[1]);

      // Bound the counts by the limit width
      h_subch : assert (u_sparing.subch_q == '0);
      h_rank : assert (!engine_rank[1]);
      h_end : assert (u_sparing.end_q <= LineBound);
      h_mark : assert (engine_mark <= LineBound);
      h_next : assert (engine_next <= LineBound);
      h_retry_limit : assert (u_sparing.retry_limit_q <= HF_SPARE_RETRY_W'(1));
      h_never_spared : assert (u_sparing.rank_spared_q == '0);
      h_unused_stopped : assert (u_sparing.stopped_q[HF_RANKS-1:2] == '0);
      h_restart_stopped : assert ((u_sparing.restart_pend_q & ~u_sparing.stopped_q) == '0);
      h_stop_active : assert (!u_sparing.stop_q || engine_active);

      // Relate the window of the running rank to its slots
      h_span :
      assert (!engine_active ||
              (engine_mark <= engine_next && engine_span == CountW'(u_sparing.occ_q) &&
               u_sparing.occ_q <= OccW'(InFlight)));
      h_next_end :
      assert (!engine_active || engine_next <= u_sparing.end_q || engine_next == engine_mark);
      h_active_mark :
      assert (!engine_active || engine_mark == {1'b0, u_sparing.rank_mark_q[engine_rank]});
      h_active_not_stopped : assert (!engine_active || !u_sparing.stopped_q[engine_rank]);
      h_idle_clean :
      assert (engine_active ||
              (u_sparing.slot_q == '0 && !u_sparing.req_valid_q && !unlock1_valid &&
               !unlock2_valid));
      h_request :
      assert (!u_sparing.req_valid_q ||
              (u_sparing.slot_q[u_sparing.req_line_q[SlotW-1:0]] == SlotIssued &&
               {1'b0, u_sparing.req_line_q} == slot_line[u_sparing.req_line_q[SlotW-1:0]]));

      // Match open entries to issued slots and held entries to the unlock stages
      h_unlock1_context :
      assert (!unlock1_valid ||
              (u_sparing.unlock1_q.subch == '0 &&
               u_sparing.unlock1_q.wctx[HF_WCTX_W-1:EntryW] == '0));
      h_unlock1 :
      assert (!unlock1_valid ||
              (entry_q[unlock1_entry] == EntryHeld &&
               u_sparing.slot_q[entry_slot_q[unlock1_entry]] != SlotIssued));
      h_unlock2_context :
      assert (!unlock2_valid ||
              (u_sparing.unlock2_q.subch == '0 &&
               u_sparing.unlock2_q.wctx[HF_WCTX_W-1:EntryW] == '0));
      h_unlock2 :
      assert (!unlock2_valid ||
              (entry_q[unlock2_entry] == EntryHeld && !slot_open[entry_slot_q[unlock2_entry]]));
      h_unlock_distinct :
      assert (!(unlock1_valid && unlock2_valid) || unlock1_entry != unlock2_entry);

      // Hold the rule for the watched line in every cycle, locked or not
      h_layout : assert (!watch_taken_q || layout_spared == stored_spared_q);
    end
  end

  for (genvar k = 0; k < HF_RANKS; k++) begin : g_rank_inv
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        h_rank_mark : assert ({1'b0, u_sparing.rank_mark_q[k]} <= LineBound);
        if (k >= 2) begin
          h_rank_unused :
          assert (u_sparing.rank_mark_q[k] == '0 && u_sparing.rank_window_q[k] == '0);
        end
      end
    end
  end

  for (genvar i = 0; i < InFlight; i++) begin : g_slot_inv
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        h_slot_state : assert (u_sparing.slot_q[i] != 2'd3);
        h_slot_window :
        assert (u_sparing.slot_q[i] == SlotFree ||
                (engine_active && slot_line[i] < engine_next && !engine_window[i] &&
                 u_sparing.slot_retries_q[i] <= u_sparing.retry_limit_q));
        h_slot_issued :
        assert ((u_sparing.slot_q[i] == SlotIssued) == (slot_requested[i] || slot_open[i]));
        h_slot_once : assert (!(slot_requested[i] && slot_open[i]));
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry_inv
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        h_entry_state : assert (entry_q[e] != 2'd3);
        h_entry_open :
        assert (entry_q[e] != EntryOpen ||
                (u_sparing.slot_q[entry_slot_q[e]] == SlotIssued &&
                 entry_watch_q[e] == (engine_rank == watch_rank_q &&
                                      slot_line[entry_slot_q[e]] == CountW'(watch_line_q))));
        h_entry_held :
        assert ((entry_q[e] == EntryHeld) ==
                ((unlock1_valid && unlock1_entry == EntryW'(e)) ||
                 (unlock2_valid && unlock2_entry == EntryW'(e))));
        h_entry_watch_slot :
        assert (entry_q[e] == EntryFree || !entry_watch_q[e] ||
                entry_slot_q[e] == watch_line_q[SlotW-1:0]);
      end
    end
    for (genvar f = e + 1; f < Entries; f++) begin : g_pair
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          h_open_distinct :
          assert (!(entry_q[e] == EntryOpen && entry_q[f] == EntryOpen) ||
                  entry_slot_q[e] != entry_slot_q[f]);
        end
      end
    end
  end

  // Show the stop with a late OKAY, the restart and the watched line published and retried
  logic stopped_once_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stopped_once_q <= 1'b0;
    else if (event_valid && event_rec.kind == HF_EV_SPARE_STOP) stopped_once_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && watch_taken_q) begin
      c_watch_published :
      cover (!rank.spared && rank.window != '0 && stored_spared_q && !watch_locked);
      c_stop : cover (event_valid && event_rec.kind == HF_EV_SPARE_STOP);
      c_restart_done : cover (stopped_once_q && event_valid && event_rec.kind == HF_EV_SPARE_DONE);
      c_release_published : cover (watch_release && stored_spared_q && rank_line >= rank.watermark);
      c_release_failed : cover (watch_release && !u_sparing.unlock2_q.okay);
      c_late_okay : cover (u_sparing.stop_q && u_sparing.done_okay);
      c_okay_on_step : cover (u_sparing.done_okay && u_sparing.advance);
      c_restart_skip : cover (stopped_once_q && u_sparing.load_skip);
    end
  end

endmodule
