// Sparing engine testbench

module tb_hf_sparing
  import hf_pkg::*;
#(
    // Lines in flight and background reserve of a wider build, 0 for the shipped one
    parameter int unsigned Window = 0
);

  // Widen the sparing window together with the reserve that holds its lines
  function automatic hf_cfg_t widen(hf_cfg_t base, int unsigned lines);
    hf_cfg_t cfg;
    cfg = base;
    cfg.SpareInFlight = lines;
    cfg.WrCtxRsv = lines;
    return cfg;
  endfunction

  localparam hf_cfg_t Cfg = (Window == 0) ? HF_CFG_DEFAULT : widen(HF_CFG_DEFAULT, Window);
  localparam int Subch = int'(Cfg.NumSubch);
  localparam int InFlight = int'(Cfg.SpareInFlight);
  localparam int WctxCount = 1 << HF_WCTX_W;
  localparam int Reserve = int'(Cfg.WrCtxRsv);
  localparam int RateLines = 256;
  localparam int RateLatency = 40;
  localparam real RateTarget = 0.25;
  localparam int RankLines = 1 << HF_RANK_LINE_W;
  localparam int TimeLimit = 100000;
  // Slowest sequence of the port model, taken by the lines that complete after a stop
  localparam int SlowLatency = 300;
  localparam int MaxRetry = int'(hf_default_rt_cfg(Cfg).spare_retry);
  // A line takes at most SlowLatency cycles a try and MaxRetry + 1 tries, so twice that with no
  // handshake at the ports while work is outstanding is a hang. TimeLimit still bounds each job.
  localparam int WatchdogCycles = 2 * SlowLatency * (MaxRetry + 1);
  localparam logic [HF_RANK_LINE_W-1:0] AllLines = '1;

  // DUT connections
  logic clk;
  logic rst_n;
  hf_rt_cfg_t rt_cfg;
  logic spare_valid;
  hf_spare_req_t spare;
  logic spare_ready;
  logic [Subch-1:0] bg_valid;
  hf_bg_req_t [Subch-1:0] bg;
  logic [Subch-1:0] bg_ready;
  logic [Subch-1:0] done_valid;
  hf_bg_done_t [Subch-1:0] done;
  logic [Subch-1:0] unlock_valid;
  logic [Subch-1:0][HF_WCTX_W-1:0] unlock_wctx;
  logic [Subch-1:0][HF_RANKS-1:0] spared;
  logic [Subch-1:0][HF_RANKS-1:0][HF_RANK_LINE_W-1:0] watermark;
  logic [Subch-1:0][HF_RANKS-1:0][HF_SPARE_WINDOW_W-1:0] window;
  logic [Subch-1:0][HF_RANKS-1:0] busy;
  logic [Subch-1:0][HF_RANKS-1:0] stopped;
  logic event_valid;
  hf_event_t event_rec;

  hf_sparing #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rt_cfg_i      (rt_cfg),
      .spare_valid_i (spare_valid),
      .spare_i       (spare),
      .spare_ready_o (spare_ready),
      .bg_valid_o    (bg_valid),
      .bg_o          (bg),
      .bg_ready_i    (bg_ready),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Results
  int passed;
  int failed;
  string test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("[%0t] FAIL %s: %s", $time, test_name, what);
    end
  endfunction

  // Behaviour of the background port of one subchannel
  typedef struct {
    longint line;
    int wctx;
    bit started;
    int due;
  } seq_t;

  typedef enum {
    WctxFree,
    WctxBusy,
    WctxOkay,
    WctxError
  } wctx_e;

  int ready_pct;
  int err_pct;
  int lat_min;
  int lat_max;
  int max_seq;
  int slow_every;
  int cycle;

  seq_t pending[Subch][$];
  wctx_e wctx_state[Subch][WctxCount];
  longint wctx_line[Subch][WctxCount];
  // Line lock holders per subchannel, keyed by the subchannel line
  int lock_owner[Subch][longint];
  // Lines that already took their one slow error response
  bit slow_failed[Subch][longint];
  // Lines whose every write-back fails, and error responses per line
  bit always_fail[Subch][longint];
  int line_errors[Subch][longint];
  // Sequence latency of single lines, over the port's range
  int line_latency[Subch][longint];

  // Stored layout: lines spared in memory, per rank {subch, rank}. A write-back answered OKAY
  // counts as stored from the clock edge that takes its completion.
  bit stored_spared[Subch*HF_RANKS][int];
  longint okay_now[$];
  int pre_spared_below[Subch*HF_RANKS];
  int last_mark[Subch*HF_RANKS];
  bit last_spared[Subch*HF_RANKS];

  // Rank state of the previous cycle, which the scheduler acts on in this one
  logic [Subch-1:0][HF_RANKS-1:0][HF_RANK_LINE_W-1:0] prev_watermark;
  logic [Subch-1:0][HF_RANKS-1:0][HF_SPARE_WINDOW_W-1:0] prev_window;
  logic [Subch-1:0][HF_RANKS-1:0] prev_spared;
  logic [Subch-1:0][HF_RANKS-1:0] prev_busy;
  bit prev_valid;
  bit okay_prev;

  // Cases reached over the whole run
  int publish_on_step;
  int late_okays;
  int late_errors;
  int skipped_lines;

  // Running job as the testbench sees it
  bit job_active;
  int job_subch;
  int job_rank;
  int job_dev;
  int job_first;
  int job_end;
  int job_issued;
  int job_start;
  int job_errors;
  int job_err_events;
  int job_done_events;
  int job_stop_events;
  int job_stop_line;
  int job_stop_info;
  int job_retries;
  bit job_given_up;
  bit job_end_stored;
  int job_give_up_line;
  longint job_last_request;
  int job_after_stop;
  int job_tries[longint];
  bit busy_unknown;
  longint err_lines[$];

  // Progress watchdog
  int quiet_cycles;
  int longest_quiet;
  int seen_cycle;
  string seen;
  logic [Subch-1:0][HF_RANKS-1:0] seen_busy;
  logic [Subch-1:0][HF_RANKS-1:0] seen_stopped;

  function automatic int rank_of(int s, int r);
    return s * HF_RANKS + r;
  endfunction

  function automatic longint sub_line(int r, int line);
    return (longint'(r) << HF_RANK_LINE_W) | longint'(line);
  endfunction

  function automatic bit is_spared_stored(int idx, int line);
    if (line < pre_spared_below[idx]) return 1'b1;
    return stored_spared[idx].exists(line);
  endfunction

  // Layout the scheduler would choose from the rank state
  function automatic bit layout_spared(logic is_spared, logic [HF_RANK_LINE_W-1:0] mark,
                                       logic [HF_SPARE_WINDOW_W-1:0] bits, int line);
    if (is_spared || line < int'(mark)) return 1'b1;
    return line < int'(mark) + InFlight && bits[line%InFlight];
  endfunction

  function automatic bit reads_spared(int s, int r, int line);
    return layout_spared(spared[s][r], watermark[s][r], window[s][r], line);
  endfunction

  function automatic bit read_spared_before(int s, int r, int line);
    return layout_spared(prev_spared[s][r], prev_watermark[s][r], prev_window[s][r], line);
  endfunction

  // Window bits from the stored lines: bit i for the one line from the watermark on that
  // lies within the window and leaves i over the window size
  function automatic logic [HF_SPARE_WINDOW_W-1:0] expected_window(int s, int r);
    logic [HF_SPARE_WINDOW_W-1:0] bits;
    int mark;
    bits = '0;
    if (spared[s][r]) return bits;
    mark = int'(watermark[s][r]);
    for (int line = mark; line < mark + InFlight && line < RankLines; line++) begin
      bits[line%InFlight] = is_spared_stored(rank_of(s, r), line);
    end
    return bits;
  endfunction

  // Watermark from the stored lines: the first line of a pass that is not spared
  function automatic int expected_mark(int s, int r, int first, int limit_end);
    int mark;
    mark = first;
    while (mark < limit_end && is_spared_stored(rank_of(s, r), mark)) mark++;
    return mark;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < Subch; s++) begin
      pending[s].delete();
      lock_owner[s].delete();
      slow_failed[s].delete();
      always_fail[s].delete();
      line_errors[s].delete();
      line_latency[s].delete();
      for (int w = 0; w < WctxCount; w++) wctx_state[s][w] = WctxFree;
    end
    for (int i = 0; i < Subch * HF_RANKS; i++) begin
      stored_spared[i].delete();
      pre_spared_below[i] = 0;
      last_mark[i] = 0;
      last_spared[i] = 1'b0;
    end
    job_active   = 1'b0;
    busy_unknown = 1'b0;
    prev_valid   = 1'b0;
    okay_prev    = 1'b0;
    err_lines.delete();
    okay_now.delete();
    quiet_cycles = 0;
    seen_cycle = cycle;
    seen = "the reset";
    seen_busy = '0;
    seen_stopped = '0;
  endfunction

  // Contexts other than w that hold the lock of a line
  function automatic int other_holders(int s, int w, longint line);
    int count;
    count = 0;
    for (int i = 0; i < WctxCount; i++) begin
      if (i != w && wctx_state[s][i] != WctxFree && wctx_line[s][i] == line) count++;
    end
    return count;
  endfunction

  function automatic int free_wctx(int s);
    int start;
    start = $urandom % WctxCount;
    for (int i = 0; i < WctxCount; i++) begin
      if (wctx_state[s][(start+i)%WctxCount] == WctxFree) return (start + i) % WctxCount;
    end
    return -1;
  endfunction

  // Count the write contexts held from the reserve until their unlock
  function automatic int used_wctx(int s);
    int used;
    used = 0;
    for (int i = 0; i < WctxCount; i++) if (wctx_state[s][i] != WctxFree) used++;
    return used;
  endfunction

  // Pick every slow_every-th line to be slow and to fail once
  function automatic bit is_slow(longint line);
    return slow_every > 0 && (line % slow_every) == 0;
  endfunction

  // Inputs for the coming clock edge
  task automatic drive_inputs();
    for (int s = 0; s < Subch; s++) begin
      bg_ready[s] = ($urandom % 100) < ready_pct && pending[s].size() < max_seq &&
          used_wctx(s) < Reserve;
      done_valid[s] = 1'b0;
      done[s] = '0;
    end
    for (int s = 0; s < Subch; s++) begin
      int   ready_idx[$];
      int   pick;
      seq_t item;
      // Start sequences whose line lock is free
      foreach (pending[s][i]) begin
        if (!pending[s][i].started && !lock_owner[s].exists(pending[s][i].line)) begin
          pending[s][i].started = 1'b1;
          pending[s][i].due = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
          if (slow_every > 0) begin
            pending[s][i].due = cycle + (is_slow(pending[s][i].line) ? lat_max : lat_min);
          end
          if (line_latency[s].exists(pending[s][i].line)) begin
            pending[s][i].due = cycle + line_latency[s][pending[s][i].line];
          end
          lock_owner[s][pending[s][i].line] = pending[s][i].wctx;
        end
      end
      foreach (pending[s][i]) begin
        if (pending[s][i].started && pending[s][i].due <= cycle) ready_idx.push_back(i);
      end
      if (ready_idx.size() == 0) continue;
      // Complete one due sequence, any of them
      pick = ready_idx[$urandom%ready_idx.size()];
      item = pending[s][pick];
      pending[s].delete(pick);
      done_valid[s] = 1'b1;
      done[s].kind = HF_KIND_SPARE;
      done[s].line = HF_SUB_LINE_W'(item.line);
      done[s].wctx = HF_WCTX_W'(item.wctx);
      done[s].written = 1'b1;
      done[s].err = ($urandom % 100) < err_pct;
      if (slow_every > 0) begin
        done[s].err = is_slow(item.line) && !slow_failed[s].exists(item.line);
        if (done[s].err) slow_failed[s][item.line] = 1'b1;
      end
      if (always_fail[s].exists(item.line)) done[s].err = 1'b1;
      if (job_given_up) begin
        if (done[s].err) late_errors++;
        else late_okays++;
      end
      if (done[s].err) begin
        wctx_state[s][item.wctx] = WctxError;
        job_errors++;
        err_lines.push_back(item.line);
        line_errors[s][item.line] = line_errors[s].exists(item.line) ?
            line_errors[s][item.line] + 1 : 1;
        // The first line to fail its last allowed try stops the pass
        job_tries[item.line] = job_tries.exists(item.line) ? job_tries[item.line] + 1 : 1;
        if (!job_given_up && job_tries[item.line] > job_retries) begin
          job_given_up = 1'b1;
          job_give_up_line = int'(item.line & (RankLines - 1));
          job_last_request = bg_valid[s] ? longint'(bg[s].line) : -1;
        end
      end else begin
        wctx_state[s][item.wctx] = WctxOkay;
        okay_now.push_back(item.line);
      end
    end
  endtask

  // Lines locked by a sequence of the model
  function automatic bit locked(int s, int r, int line);
    return lock_owner[s].exists(sub_line(r, line));
  endfunction

  // Check the outputs after the inputs settle, then apply the handshakes of the edge
  task automatic observe();
    // Requests taken at this edge
    for (int s = 0; s < Subch; s++) begin
      if (bg_valid[s] && bg_ready[s]) begin
        longint line;
        int rline;
        int wctx;
        seq_t item;
        line  = longint'(bg[s].line);
        rline = int'(line & (RankLines - 1));
        check(bg[s].kind == HF_KIND_SPARE, "request kind");
        check(job_active && s == job_subch && int'(line >> HF_RANK_LINE_W) == job_rank, $sformatf(
              "request on subchannel %0d line 0x%08x outside the job", s, line));
        check(rline >= job_first && rline < job_end, $sformatf(
              "request line %0d outside %0d to %0d", rline, job_first, job_end));
        check(
            rline >= int'(watermark[s][job_rank]) &&
              rline < int'(watermark[s][job_rank]) + InFlight,
            $sformatf("request line %0d outside the window at %0d", rline, watermark[s][job_rank]));
        // Distinct lines: a line may repeat only behind its own errored sequence
        foreach (pending[s][i]) begin
          check(pending[s][i].line != line, $sformatf("line %0d issued twice in flight", rline));
        end
        // A published line is never read again, and every other line only in degraded form
        check(!is_spared_stored(rank_of(s, job_rank), rline), $sformatf(
              "request line %0d already stored spared", rline));
        if (lock_owner[s].exists(line)) begin
          check(wctx_state[s][lock_owner[s][line]] == WctxError, $sformatf(
                "line %0d issued while its OKAY sequence holds the lock", rline));
        end
        // Only the request already presented when the pass stopped may still be taken
        if (job_given_up) begin
          check(line == job_last_request, $sformatf(
                "line %0d issued after the pass stopped at line %0d", rline, job_give_up_line));
          job_last_request = -1;
          job_after_stop++;
        end
        wctx = free_wctx(s);
        wctx_state[s][wctx] = WctxBusy;
        wctx_line[s][wctx] = line;
        item.line = line;
        item.wctx = wctx;
        item.started = 1'b0;
        item.due = 0;
        pending[s].push_back(item);
        job_issued++;
      end
    end

    // Unlocks
    for (int s = 0; s < Subch; s++) begin
      if (unlock_valid[s]) begin
        int w;
        longint line;
        int r;
        w = int'(unlock_wctx[s]);
        line = wctx_line[s][w];
        r = int'(line >> HF_RANK_LINE_W);
        check(wctx_state[s][w] inside {WctxOkay, WctxError}, $sformatf(
              "unlock of write context %0d in state %s", w, wctx_state[s][w].name()));
        // The last lock of a line goes only once the rank state of the cycle before already
        // reads it in its stored layout, so a waiting request sees that layout when it issues
        if (other_holders(s, w, line) == 0) begin
          check(prev_valid && read_spared_before(s, r, int'(line & (RankLines - 1))
                ) == is_spared_stored(rank_of(s, r), int'(line & (RankLines - 1))), $sformatf(
                "line %0d unlocked stored %0s with the watermark at %0d and window 0x%0h a cycle before",
                line & (RankLines - 1),
                is_spared_stored(
                    rank_of(s, r), int'(line & (RankLines - 1))
                ) ? "spared" : "degraded",
                prev_watermark[s][r],
                prev_window[s][r]
                ));
        end
        if (lock_owner[s].exists(line) && lock_owner[s][line] == w) lock_owner[s].delete(line);
        wctx_state[s][w] = WctxFree;
      end
    end

    // Rank state: monotonic watermark over spared lines only
    for (int s = 0; s < Subch; s++) begin
      for (int r = 0; r < HF_RANKS; r++) begin
        int idx;
        int mark;
        idx  = rank_of(s, r);
        mark = int'(watermark[s][r]);
        check(mark >= last_mark[idx], $sformatf(
              "watermark of %0d.%0d fell from %0d to %0d", s, r, last_mark[idx], mark));
        for (int line = last_mark[idx]; line < mark; line++) begin
          check(is_spared_stored(idx, line), $sformatf(
                "watermark of %0d.%0d passed line %0d, not written back OKAY", s, r, line));
        end
        if (spared[s][r] && !last_spared[idx]) begin
          check(job_active && s == job_subch && r == job_rank && job_end == RankLines,
                "spared flag without a whole-rank job");
        end
        last_mark[idx]   = mark;
        last_spared[idx] = spared[s][r];

        // Window bits, and no change at all while the rank is not running
        check(window[s][r] == expected_window(s, r), $sformatf(
              "window of %0d.%0d is 0x%0h, expected 0x%0h with the watermark at %0d",
              s,
              r,
              window[s][r],
              expected_window(
                  s, r
              ),
              mark
              ));
        if (prev_valid && !prev_busy[s][r]) begin
          check(watermark[s][r] == prev_watermark[s][r] && window[s][r] == prev_window[s][r],
                $sformatf("rank %0d.%0d changed while not running", s, r));
        end
        // A new window bit belongs to a line whose lock is still held
        for (int i = 0; i < InFlight; i++) begin
          if (prev_valid && window[s][r][i] && !prev_window[s][r][i] &&
              watermark[s][r] == prev_watermark[s][r]) begin
            int line;
            line = mark + ((i - mark % InFlight + InFlight) % InFlight);
            check(locked(s, r, line), $sformatf(
                  "window bit of line %0d of %0d.%0d set without its lock", line, s, r));
          end
        end
      end
    end

    // Every unlocked line near the window reads in its stored layout
    if (job_active) begin
      int idx;
      int mark;
      idx  = rank_of(job_subch, job_rank);
      mark = int'(watermark[job_subch][job_rank]);
      for (int line = mark - 2; line < mark + InFlight + 4; line++) begin
        if (line < 0 || line >= RankLines) continue;
        if (locked(job_subch, job_rank, line)) continue;
        check(reads_spared(job_subch, job_rank, line) == is_spared_stored(idx, line), $sformatf(
              "line %0d reads %s but is stored %s",
              line,
              reads_spared(
                  job_subch, job_rank, line
              ) ? "spared" : "degraded",
              is_spared_stored(
                  idx, line
              ) ? "spared" : "degraded"
              ));
      end
    end

    // Busy flag and start handshake
    for (int s = 0; s < Subch; s++) begin
      for (int r = 0; r < HF_RANKS; r++) begin
        bit expect_busy;
        expect_busy = job_active && s == job_subch && r == job_rank && job_done_events == 0 &&
            job_stop_events == 0 &&
            !(event_valid && event_rec.kind inside {HF_EV_SPARE_DONE, HF_EV_SPARE_STOP});
        if (!busy_unknown) begin
          check(busy[s][r] == expect_busy, $sformatf(
                "rank %0d.%0d busy %0d, expected %0d", s, r, busy[s][r], expect_busy));
        end
        if (expect_busy) check(!spare_ready, "start accepted while a rank is being spared");
      end
    end

    // Events
    if (event_valid) begin
      check(job_active, "event without a job");
      check(
          int'(event_rec.subch) == job_subch && int'(event_rec.rank) == job_rank &&
            int'(event_rec.dev) == job_dev,
          "event names another rank");
      if (event_rec.kind == HF_EV_SPARE_ERR) begin
        longint line;
        job_err_events++;
        line = (err_lines.size() > 0) ? err_lines.pop_front() : -1;
        check(longint'(event_rec.info) == line, $sformatf(
              "error event for line 0x%08x, expected 0x%08x", event_rec.info, line));
      end else if (event_rec.kind == HF_EV_SPARE_STOP) begin
        job_stop_events++;
        job_stop_info = int'(event_rec.info);
        // Every issued line has completed and every lock of the pass is gone
        check(job_given_up, "stop event with no line given up");
        check(pending[job_subch].size() == 0, $sformatf(
              "stop event with %0d sequences open", pending[job_subch].size()));
        check(lock_owner[job_subch].size() == 0 && used_wctx(job_subch) == 0, $sformatf(
              "stop event with %0d line locks held", lock_owner[job_subch].size()));
        check(stopped[job_subch][job_rank] && !busy[job_subch][job_rank],
              "stop event before the rank reads stopped");
      end else begin
        check(event_rec.kind == HF_EV_SPARE_DONE, $sformatf(
              "unexpected event kind %0d", event_rec.kind));
        job_done_events++;
      end
    end

    // Count publications at the edge that also steps the watermark
    if (prev_valid && okay_prev && job_active &&
        watermark[job_subch][job_rank] != prev_watermark[job_subch][job_rank]) begin
      publish_on_step++;
    end
    okay_prev = okay_now.size() > 0;

    // Take the completions of this edge into the stored layout
    foreach (okay_now[i]) begin
      stored_spared[rank_of(job_subch, int'(okay_now[i]>>HF_RANK_LINE_W))][
          int'(okay_now[i]&(RankLines-1))] = 1'b1;
    end
    okay_now.delete();
    prev_watermark = watermark;
    prev_window = window;
    prev_spared = spared;
    prev_busy = busy;
    prev_valid = 1'b1;
  endtask

  // Stop the run once work is outstanding and no handshake has moved for WatchdogCycles. The
  // test waits with nothing outstanding only while no rank runs and no start can be taken.
  task automatic watch_progress();
    bit armed;
    bit moved;
    armed = job_active || busy != '0 || (spare_valid && rt_cfg.spare_en);
    moved = 1'b0;
    for (int s = 0; s < Subch; s++) begin
      if (pending[s].size() > 0) armed = 1'b1;
      if (bg_valid[s] && bg_ready[s]) begin
        moved = 1'b1;
        seen  = $sformatf("request for line 0x%08x on subchannel %0d", bg[s].line, s);
      end
      if (done_valid[s]) begin
        moved = 1'b1;
        seen  = $sformatf("completion of line 0x%08x on subchannel %0d", done[s].line, s);
      end
      if (unlock_valid[s]) begin
        moved = 1'b1;
        seen  = $sformatf("unlock of write context %0d on subchannel %0d", unlock_wctx[s], s);
      end
    end
    if (event_valid) begin
      moved = 1'b1;
      seen  = $sformatf("event %s for line 0x%08x", event_rec.kind.name(), event_rec.info);
    end
    if (spare_valid && spare_ready) begin
      moved = 1'b1;
      seen  = $sformatf("start of rank %0d.%0d", spare.subch, spare.rank);
    end
    if (busy != seen_busy || stopped != seen_stopped) begin
      moved = 1'b1;
      seen  = $sformatf("busy 0x%0h and stopped 0x%0h", busy, stopped);
    end
    seen_busy = busy;
    seen_stopped = stopped;

    if (moved) seen_cycle = cycle;
    quiet_cycles = (moved || !armed) ? 0 : quiet_cycles + 1;
    if (quiet_cycles > longest_quiet) longest_quiet = quiet_cycles;
    if (quiet_cycles > WatchdogCycles) begin
      $display(
          "[%0t] FAIL %s: sparing watchdog at cycle %0d, no request, completion or event for %0d cycles, last seen %s at cycle %0d",
          $time, test_name, cycle, quiet_cycles, seen, seen_cycle);
      $display("test-sparing: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "sparing watchdog");
    end
  endtask

  // One clock cycle of the model
  task automatic step();
    @(negedge clk);
    cycle++;
    drive_inputs();
    #1;
    observe();
    watch_progress();
  endtask

  // Present a start and take it at the next edge
  task automatic start_job(string name, int s, int r, int dev, int limit_lines, int first_line);
    int waited;
    test_name = name;
    rt_cfg.spare_limit = (limit_lines >= RankLines) ? AllLines : HF_RANK_LINE_W'(limit_lines - 1);
    spare.subch = HF_SUBCH_W'(s);
    spare.rank = HF_RANK_W'(r);
    spare.dev = HF_DEV_W'(dev);
    spare_valid = 1'b1;
    waited = 0;
    #0;
    while (!spare_ready && waited < TimeLimit) begin
      step();
      waited++;
    end
    check(spare_ready, "start not accepted");
    job_active = 1'b1;
    job_subch = s;
    job_rank = r;
    job_dev = dev;
    job_first = first_line;
    job_end = (limit_lines < first_line) ? first_line : limit_lines;
    job_issued = 0;
    job_errors = 0;
    job_err_events = 0;
    job_done_events = 0;
    job_stop_events = 0;
    job_stop_line = RankLines;
    job_retries = int'(rt_cfg.spare_retry);
    job_given_up = 1'b0;
    job_after_stop = 0;
    job_tries.delete();
    job_end_stored = is_spared_stored(rank_of(s, r), job_end);
    job_start = cycle;
    @(posedge clk);
    #1;
    spare_valid = 1'b0;
    spare = '0;
  endtask

  // Step until the done event of the running rank
  task automatic wait_done();
    while (job_done_events == 0 && cycle - job_start < TimeLimit) step();
  endtask

  // Check the rank once its done event has been seen
  task automatic finish_job(output int cycles);
    bit whole;
    int s;
    int r;
    s = job_subch;
    r = job_rank;
    whole = job_end >= RankLines;
    cycles = cycle - job_start;
    check(job_done_events == 1, $sformatf("no done event in %0d cycles", cycles));
    // Let the last unlocks leave
    for (int i = 0; i < 4; i++) step();
    job_active = 1'b0;
    check(lock_owner[s].size() == 0, $sformatf(
          "%0d line locks left after the done event", lock_owner[s].size()));
    check(pending[s].size() == 0, "sequences left after the done event");
    check(job_err_events == job_errors, $sformatf(
          "%0d error events for %0d error responses", job_err_events, job_errors));
    check(!job_given_up && job_stop_events == 0, "a finished pass gave a line up");
    if (whole) begin
      check(spared[s][r] && &watermark[s][r], "whole rank not reported spared");
    end else begin
      check(!spared[s][r] && int'(watermark[s][r]) == job_end, $sformatf(
            "watermark %0d, expected %0d", watermark[s][r], job_end));
    end
    for (int line = job_first; line < job_end; line++) begin
      check(is_spared_stored(rank_of(s, r), line), $sformatf("line %0d not spared", line));
    end
    if (!whole) begin
      check(job_end_stored || !is_spared_stored(rank_of(s, r), job_end),
            "line at the limit was written");
    end
    check(busy == '0, "busy after the done event");
    $display("[%0t] %s: %0d lines in %0d cycles, %0d error responses, %0d issued", $time,
             test_name, job_end - job_first, cycles, job_errors, job_issued);
  endtask

  task automatic run_job(string name, int s, int r, int dev, int limit_lines, int first_line,
                         output int cycles);
    start_job(name, s, r, dev, limit_lines, first_line);
    wait_done();
    finish_job(cycles);
  endtask

  // Step until the running rank stops or ends
  task automatic wait_end();
    while (job_done_events == 0 && job_stop_events == 0 && cycle - job_start < TimeLimit) step();
  endtask

  // Run a rank with lines whose every write-back fails, and check it once it has stopped.
  // Lines in slow_lines take lat_slow cycles, so they complete after the stop.
  task automatic run_stop_job(string name, int s, int r, int dev, int limit_lines, int first_line,
                              int retries, int fail_lines[$], int slow_lines[$], int lat_slow,
                              output int cycles);
    int errors;
    int mark;
    int late_before;
    check(retries <= MaxRetry && lat_slow <= SlowLatency, $sformatf(
          "%0d retries at %0d cycles beyond the watchdog's bound", retries, lat_slow));
    rt_cfg.spare_retry = HF_SPARE_RETRY_W'(retries);
    foreach (fail_lines[i]) always_fail[s][sub_line(r, fail_lines[i])] = 1'b1;
    foreach (slow_lines[i]) line_latency[s][sub_line(r, slow_lines[i])] = lat_slow;
    late_before = late_okays;
    start_job(name, s, r, dev, limit_lines, first_line);
    wait_end();
    cycles = cycle - job_start;
    check(job_stop_events == 1 && job_done_events == 0, $sformatf(
          "%0d stop and %0d done events in %0d cycles", job_stop_events, job_done_events, cycles));
    check(job_given_up && job_stop_info == job_give_up_line, $sformatf(
          "stop event names line %0d, expected %0d", job_stop_info, job_give_up_line));

    // Every lock and context is free
    for (int i = 0; i < 4; i++) step();
    job_active = 1'b0;
    check(lock_owner[s].size() == 0, $sformatf(
          "%0d line locks left after the stop", lock_owner[s].size()));
    check(used_wctx(s) == 0, $sformatf("%0d write contexts held after the stop", used_wctx(s)));
    check(pending[s].size() == 0, "sequences left after the stop");
    check(job_err_events == job_errors, $sformatf(
          "%0d error events for %0d error responses", job_err_events, job_errors));
    errors = job_tries.exists(sub_line(r, job_give_up_line)) ?
        job_tries[sub_line(r, job_give_up_line)] : 0;
    check(errors == retries + 1, $sformatf(
          "line %0d failed %0d times, expected %0d", job_give_up_line, errors, retries + 1));

    // The watermark stands on the first line of the pass not stored spared, at or below the
    // line given up, and no line at or above the window end is stored spared
    mark = expected_mark(s, r, first_line, limit_lines);
    check(!spared[s][r] && int'(watermark[s][r]) == mark && mark <= job_give_up_line, $sformatf(
          "watermark %0d, expected %0d", watermark[s][r], mark));
    for (int line = mark + InFlight; line < limit_lines; line++) begin
      check(!is_spared_stored(rank_of(s, r), line), $sformatf(
            "line %0d stored spared beyond the window at %0d", line, mark));
    end
    check(stopped[s][r], "rank not reported stopped");
    check(busy == '0, "busy after the stop");
    if (slow_lines.size() > 0) begin
      check(late_okays > late_before, "no write-back answered OKAY after the stop");
    end
    $display(
        "[%0t] %s: stopped at line %0d after %0d cycles, %0d error responses, watermark %0d, window 0x%0h, %0d requests taken after the stop",
        $time, test_name, job_give_up_line, cycles, job_errors, watermark[s][r], window[s][r],
        job_after_stop);
    rt_cfg.spare_retry = hf_default_rt_cfg(Cfg).spare_retry;
    for (int i = 0; i < Subch; i++) line_latency[i].delete();
  endtask

  // Lift every fault and restart the stopped ranks with one request. They run one at a time
  // and each goes on from its watermark, ahead of a start presented once the request is in.
  // spare_en drops while each rank runs, so the next one waits until this one is checked.
  task automatic restart_stopped(string name, int subchs[$], int ranks[$], int devs[$],
                                 int limit_lines, bit waiting_start);
    int waited;
    int found;
    int cycles;
    int published;
    for (int s = 0; s < Subch; s++) always_fail[s].delete();
    test_name = name;
    rt_cfg.spare_limit = (limit_lines >= RankLines) ? AllLines : HF_RANK_LINE_W'(limit_lines - 1);
    busy_unknown = 1'b1;
    rt_cfg.spare_restart = 1'b1;
    step();
    rt_cfg.spare_restart = 1'b0;
    spare_valid = waiting_start;
    while (subchs.size() > 0) begin
      waited = 0;
      found  = -1;
      while (found < 0 && waited < 10) begin
        step();
        waited++;
        foreach (subchs[i]) if (busy[subchs[i]][ranks[i]]) found = i;
      end
      check(found >= 0 && busy != '0, $sformatf("no stopped rank restarted, busy 0x%0h", busy));
      if (found < 0) break;
      check($countones(busy) == 1, "more than one rank busy");
      job_active = 1'b1;
      job_subch = subchs[found];
      job_rank = ranks[found];
      job_dev = devs[found];
      job_first = int'(watermark[job_subch][job_rank]);
      job_end = (limit_lines < job_first) ? job_first : limit_lines;
      job_issued = 0;
      job_errors = 0;
      job_err_events = 0;
      job_done_events = 0;
      job_stop_events = 0;
      job_stop_line = RankLines;
      job_retries = int'(rt_cfg.spare_retry);
      job_given_up = 1'b0;
      job_after_stop = 0;
      job_tries.delete();
      job_end_stored = is_spared_stored(rank_of(job_subch, job_rank), job_end);
      job_start = cycle;
      busy_unknown = 1'b0;
      check(!stopped[job_subch][job_rank], "stopped flag kept after the restart");

      // Published lines of the window are taken as done and never read again
      published = 0;
      for (int line = job_first; line < job_end; line++) begin
        if (is_spared_stored(rank_of(job_subch, job_rank), line)) published++;
      end
      rt_cfg.spare_en = 1'b0;
      wait_done();
      finish_job(cycles);
      skipped_lines += published;
      check(job_issued == job_end - job_first - published + job_errors, $sformatf(
            "%0d lines issued over %0d lines with %0d published and %0d errors",
            job_issued,
            job_end - job_first,
            published,
            job_errors
            ));
      rt_cfg.spare_en = 1'b1;
      busy_unknown = 1'b1;
      subchs.delete(found);
      ranks.delete(found);
      devs.delete(found);
    end
    busy_unknown = 1'b0;
  endtask

  task automatic set_port(int ready, int err, int lo, int hi, int depth);
    check(hi <= SlowLatency, $sformatf("latency %0d above the watchdog's %0d", hi, SlowLatency));
    ready_pct  = ready;
    err_pct    = err;
    lat_min    = lo;
    lat_max    = hi;
    max_seq    = depth;
    slow_every = 0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    spare_valid = 1'b0;
    spare = '0;
    bg_ready = '0;
    done_valid = '0;
    done = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  int cycles;
  int seed;
  int mid;
  int slow[$];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    longest_quiet = 0;
    publish_on_step = 0;
    late_okays = 0;
    late_errors = 0;
    skipped_lines = 0;
    rt_cfg = hf_default_rt_cfg(Cfg);
    set_port(100, 0, 40, 40, 64);
    do_reset();
    $display("sparing: seed %0d, %0d lines in flight, %0d reserved write contexts", seed, InFlight,
             Reserve);

    // Measure the rate in order at a fixed latency
    set_port(100, 0, RateLatency, RateLatency, 64);
    run_job("fixed latency", 0, 0, 3, RateLines, 0, cycles);
    begin
      real rate;
      rate = real'(RateLines) / real'(cycles);
      $display(
          "[%0t] sparing rate: %0d lines in %0d cycles at a %0d-cycle sequence, %.3f lines a cycle against a target of %.2f (%0s)",
          $time, RateLines, cycles, RateLatency, rate, RateTarget,
          rate >= RateTarget ? "met" : "not met");
      check(cycles < RateLines * RateLatency / InFlight + 200, $sformatf(
            "fixed latency run took %0d cycles", cycles));

      // Hold the target wherever the window covers a whole sequence at the target rate
      if (real'(InFlight) > real'(RateLatency) * RateTarget) begin
        check(rate >= RateTarget, $sformatf("rate %.3f below the target %.2f", rate, RateTarget));
      end
    end

    // Fail the slow line at the watermark once while the fast lines above it publish
    set_port(100, 0, 4, 60, 64);
    slow_every = 2 * InFlight;
    run_job("retry behind published lines", 1, 2, 4, 16 * InFlight, 0, cycles);
    check(job_errors == 8, $sformatf("%0d error responses, expected 8", job_errors));

    // Random ready, out-of-order completions and error responses
    set_port(60, 5, 10, 120, 64);
    run_job("random", 3, 2, 7, 600, 0, cycles);
    set_port(80, 30, 1, 60, 64);
    run_job("error storm", 5, 1, 0, 120, 0, cycles);
    set_port(30, 10, 1, 8, 3);
    run_job("slow port", 2, 3, 9, 80, 0, cycles);

    // Continue a partly spared rank, and a limit below its watermark
    set_port(70, 5, 5, 50, 64);
    run_job("continue", 0, 0, 3, 400, 256, cycles);
    run_job("limit below the watermark", 0, 0, 3, 100, 400, cycles);
    check(watermark[0][0] == 400, "watermark moved back");
    run_job("limit of one line", 4, 0, 1, 1, 0, cycles);

    // A second start waits for the first rank
    start_job("second start waits", 1, 3, 2, 150, 0);
    spare.subch = 6;
    spare.rank  = 0;
    spare.dev   = 5;
    spare_valid = 1'b1;
    wait_done();
    spare_valid = 1'b0;
    finish_job(cycles);
    check(cycles > 150 / InFlight, "first rank finished too early");
    run_job("second start", 6, 0, 5, 80, 0, cycles);

    // A line in the middle of a full window always fails while the lines above it are still
    // open, so they complete after the stop and publish
    set_port(100, 0, 5, 5, 64);
    mid = 32 + InFlight / 2;
    slow.delete();
    for (int line = mid + 1; line < 32 + InFlight; line++) slow.push_back(line);
    run_stop_job("stop with a full window", 1, 0, 2, 200, 0, 3, '{mid}, slow, SlowLatency, cycles);
    check(int'(watermark[1][0]) == mid, $sformatf(
          "watermark %0d, expected the line given up %0d", watermark[1][0], mid));
    check(window[1][0][InFlight-1:0] != '0, "no line published above the line given up");

    // Two lines that always fail among random errors: the first to use up its tries stops
    set_port(60, 5, 1, 80, 64);
    run_stop_job("stop among random errors", 3, 1, 5, 200, 0, 8, '{73, 70}, '{}, 0, cycles);

    // One restart request resumes both ranks ahead of a waiting start, and the lines
    // published before the stop are not read again
    spare.subch = 5;
    spare.rank  = 2;
    spare.dev   = 1;
    set_port(80, 5, 5, 40, 64);
    restart_stopped("restart over published lines", '{1, 3}, '{0, 1}, '{2, 5}, 200, 1'b1);
    run_job("start after the restarts", 5, 2, 1, 100, 0, cycles);

    // A restart with no rank stopped does nothing
    test_name = "nothing to restart";
    rt_cfg.spare_restart = 1'b1;
    step();
    rt_cfg.spare_restart = 1'b0;
    for (int i = 0; i < 20; i++) begin
      step();
      check(spare_ready && busy == '0 && bg_valid == '0, "restart without a stopped rank");
    end

    // No retries at all, with the line given up at the start of the rank
    set_port(100, 0, 5, 40, 64);
    run_stop_job("retry limit of zero", 4, 3, 7, 50, 0, 0, '{0}, '{}, 0, cycles);
    for (int s = 0; s < Subch; s++) always_fail[s].delete();

    // Stop with published lines above the line given up, then restart with a limit inside
    // the window: the watermark ends at the limit plus one and the published lines above it
    // keep their bits
    set_port(100, 0, 5, 5, 64);
    slow.delete();
    for (int line = 12; line < 8 + InFlight; line++) slow.push_back(line);
    run_stop_job("stop before a lowered limit", 6, 2, 8, 60, 0, 2, '{10}, slow, 200, cycles);
    for (int s = 0; s < Subch; s++) always_fail[s].delete();
    // The rank stopped at line 0 without retries restarts with it
    begin
      logic [HF_SPARE_WINDOW_W-1:0] window_before;
      logic [HF_SPARE_WINDOW_W-1:0] window_after;
      window_before = window[6][2];
      set_port(80, 0, 5, 40, 64);
      restart_stopped("restart after lowering the limit", '{4, 6}, '{3, 2}, '{7, 8}, 12, 1'b0);
      window_after = window[6][2];
      check(int'(watermark[6][2]) == 12 && !spared[6][2], $sformatf(
            "watermark %0d after the lowered limit, expected 12", watermark[6][2]));
      check(window_after != '0 && (window_after & ~window_before) == '0, $sformatf(
            "window 0x%0h after the lowered limit, published before 0x%0h",
            window_after,
            window_before
            ));
      for (int i = 0; i < 50; i++) begin
        step();
        check(window[6][2] == window_after && watermark[6][2] == 12,
              "window changed after the pass");
      end
    end

    // Random errors with few retries stop passes at random points, and restarts go on
    set_port(70, 15, 1, 60, 64);
    run_stop_job("random stop", 0, 1, 6, 300, 0, 1, '{250}, '{}, 0, cycles);
    for (int s = 0; s < Subch; s++) always_fail[s].delete();
    set_port(70, 5, 1, 60, 64);
    restart_stopped("restart after a random stop", '{0}, '{1}, '{6}, 300, 1'b0);

    // Starts are held while spare_en is low, a running rank goes on
    test_name = "spare_en low";
    rt_cfg.spare_en = 1'b0;
    spare.subch = 7;
    spare.rank = 1;
    spare.dev = 4;
    spare_valid = 1'b1;
    for (int i = 0; i < 200; i++) begin
      step();
      check(!spare_ready, "start accepted while spare_en is low");
    end
    spare_valid = 1'b0;
    rt_cfg.spare_en = 1'b1;
    start_job("spare_en dropped in a run", 7, 1, 4, 160, 0);
    for (int i = 0; i < 30; i++) step();
    rt_cfg.spare_en = 1'b0;
    wait_done();
    finish_job(cycles);
    rt_cfg.spare_en = 1'b1;

    // Reset in the middle of a rank, then the rank again from line 0
    start_job("reset", 2, 1, 6, 300, 0);
    for (int i = 0; i < 500; i++) step();
    check(int'(watermark[2][1]) > 0 && int'(watermark[2][1]) < 300, $sformatf(
          "reset not in mid-rank, watermark %0d", watermark[2][1]));
    do_reset();
    #1;
    check(
        watermark == '0 && window == '0 && spared == '0 && busy == '0 && bg_valid == '0 &&
          unlock_valid == '0 && stopped == '0,
        "state left after reset");
    check(spare_ready, "not ready after reset");
    run_job("after reset", 2, 1, 6, 100, 0, cycles);

    // The end of a whole rank, entered near its last line
    test_name = "whole rank";
    begin
      logic [Subch*HF_RANKS-1:0][HF_RANK_LINE_W-1:0] marks;
      marks = u_dut.rank_mark_q;
      marks[rank_of(7, 3)] = HF_RANK_LINE_W'(RankLines - 200);
      // Hold the engine's own checks while the watermark is loaded from outside
      $assertoff;
      force u_dut.rank_mark_q = marks;
      @(negedge clk);
      release u_dut.rank_mark_q;
      @(negedge clk);
      $asserton;
      #1;
      check(u_dut.rank_mark_q == marks, "watermark not loaded");
    end
    pre_spared_below[rank_of(7, 3)] = RankLines - 200;
    last_mark[rank_of(7, 3)] = RankLines - 200;
    prev_valid = 1'b0;
    set_port(70, 10, 5, 60, 64);
    run_job("whole rank", 7, 3, 8, RankLines, RankLines - 200, cycles);

    // Cases that the checks above must have met
    test_name = "cases reached";
    check(publish_on_step > 0, "no line published at an edge that stepped the watermark");
    check(late_okays > 0, "no write-back answered OKAY after a stop");
    check(skipped_lines > 0, "no restart over published lines");
    $display(
        "[%0t] sparing cases: %0d publications as the watermark stepped, %0d OKAY and %0d error completions after a stop, %0d published lines taken as done at a restart",
        $time, publish_on_step, late_okays, late_errors, skipped_lines);

    $display(
        "sparing: %0d cycles simulated, at most %0d without progress against a watchdog of %0d",
        cycle, longest_quiet, WatchdogCycles);
    $display("test-sparing: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
