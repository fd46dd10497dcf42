// Sparing layout harness

// The proof runs abc pdr, which is unbounded, so no depth limits what it shows. The engine
// has 2 lines in flight on one subchannel, with two ranks in use. Limits below 8 lines and
// retry limits of at most 1 keep the reachable counts small. Every rule that the proof uses
// is per line, per slot or per rank, so a wider window, a longer rank or more ranks repeat
// the same cases. The cover run needs 40 cycles to reach a stop with a late OKAY and the
// restart after it.
module hf_fv_layout
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings and starts
    input logic                 spare_en_i,
    input logic [          2:0] spare_limit_i,
    input logic                 spare_retry_i,
    input logic                 spare_restart_i,
    input logic                 spare_valid_i,
    input logic [HF_RANK_W-1:0] spare_rank_i,
    input logic [ HF_DEV_W-1:0] spare_dev_i,

    // Subchannel behaviour
    input logic       bg_ready_i,
    input logic       done_pick_i,
    input logic [1:0] done_entry_i,
    input logic       done_err_i,

    // Line watched by the proof, held from reset
    input logic [HF_RANK_W-1:0] watch_rank_i,
    input logic [          3:0] watch_line_i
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
      SpareInFlight: 2,
      ScrubEn: 1'b0,
      SparingEn: 1'b1,
      ExtentMgrEn: 1'b0
  };
  localparam int unsigned InFlight = Cfg.SpareInFlight;
  localparam int unsigned Entries = 4;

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
  logic [Entries-1:0] entry_slot_q;
  logic [Entries-1:0] entry_watch_q;
  logic [Entries-1:0] entry_free;
  logic [1:0] take_entry;
  logic take;
  logic watch_taken_q;
  logic [HF_RANK_W-1:0] watch_rank_q;
  logic [3:0] watch_line_q;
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
      if (entry_free[e]) take_entry = 2'(e);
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
      if (unlock_valid[0]) entry_q[unlock_wctx[0][1:0]] <= EntryFree;
      if (take) entry_q[take_entry] <= EntryOpen;
    end
  end

  // Keep the slot bit of each line, and whether it is the watched one. The engine takes only
  // the slot from a completion's line, and the rest of a line only reaches event records.
  always_ff @(posedge clk_i) begin
    if (take) begin
      entry_slot_q[take_entry]  <= bg[0].line[0];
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
      if (unlock_valid[0] && unlock_wctx[0][1:0] == 2'(e) && entry_watch_q[e]) begin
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
                          rank.window[rank_line[$clog2(
      InFlight
  )-1:0]]);

  // Use ranks 0 and 1, which share the engine like any pair of ranks
  always_comb begin
    assume (!spare_rank_i[1]);
    assume (!watch_rank_i[1]);
  end

  // A line is read in the layout it was last written in whenever its lock is free, and in
  // the last cycle of its lock, so a request that waited for it issues in that layout
  always_ff @(posedge clk_i) begin
    if (rst_ni && watch_taken_q) begin
      a_layout_stored :
      assert (!(!watch_locked || watch_release) || layout_spared == stored_spared_q);
      a_entries_free : assert (!(bg_valid[0] && bg_ready_i) || (|entry_free));
    end
  end

  // Show the stop with a late OKAY, the restart and the watched line published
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
    end
  end

endmodule
