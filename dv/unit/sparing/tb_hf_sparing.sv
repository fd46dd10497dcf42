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
    int held_wctx;
    bit revert;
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
  int revert_err_pct;
  // Lines whose every revert fails, the reverts issued per line and the lines reported lost
  bit revert_fail[Subch][longint];
  int revert_tries[Subch][longint];
  longint lost_seen[Subch][longint];

  // Stored layout: lines spared in memory, per rank {subch, rank}
  bit stored_spared[Subch*HF_RANKS][int];
  int pre_spared_below[Subch*HF_RANKS];
  int last_mark[Subch*HF_RANKS];
  bit last_spared[Subch*HF_RANKS];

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
  int job_reverts;
  int job_retries;
  int job_lost_events;
  bit busy_unknown;
  longint err_lines[$];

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
  function automatic bit reads_spared(int s, int r, int line);
    return spared[s][r] || (line < int'(watermark[s][r]));
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < Subch; s++) begin
      pending[s].delete();
      lock_owner[s].delete();
      slow_failed[s].delete();
      always_fail[s].delete();
      line_errors[s].delete();
      revert_fail[s].delete();
      revert_tries[s].delete();
      lost_seen[s].delete();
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
    err_lines.delete();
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
      // Start sequences whose line lock is free. A revert passes the lock its line already
      // holds, and takes it over until it ends.
      foreach (pending[s][i]) begin
        if (!pending[s][i].started && (!lock_owner[s].exists(
                pending[s][i].line
            ) || pending[s][i].revert)) begin
          pending[s][i].started = 1'b1;
          if (pending[s][i].revert) begin
            pending[s][i].held_wctx = lock_owner[s].exists(pending[s][i].line) ?
                lock_owner[s][pending[s][i].line] : -1;
          end
          pending[s][i].due = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
          if (slow_every > 0) begin
            pending[s][i].due = cycle + (is_slow(pending[s][i].line) ? lat_max : lat_min);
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
      if (item.revert) done[s].err = ($urandom % 100) < revert_err_pct;
      if (always_fail[s].exists(item.line)) done[s].err = 1'b1;
      if (item.revert && revert_fail[s].exists(item.line)) done[s].err = 1'b1;
      if (done[s].err) begin
        wctx_state[s][item.wctx] = WctxError;
        job_errors++;
        err_lines.push_back(item.line);
        line_errors[s][item.line] = line_errors[s].exists(item.line) ?
            line_errors[s][item.line] + 1 : 1;
        // A failed revert leaves the line spared under the lock it had before
        if (item.revert && item.held_wctx >= 0) lock_owner[s][item.line] = item.held_wctx;
      end else if (item.revert) begin
        wctx_state[s][item.wctx] = WctxOkay;
        forget_spared(s, item.line);
        job_reverts++;
      end else begin
        wctx_state[s][item.wctx] = WctxOkay;
        stored_spared[rank_of(s, int'(item.line>>HF_RANK_LINE_W))][int'(item.line&(RankLines-1))] =
            1'b1;
        // A later pass that stores a lost line spared again ends its loss
        lost_seen[s].delete(item.line);
        revert_tries[s].delete(item.line);
      end
    end
  endtask

  // A revert leaves its line stored degraded
  function automatic void forget_spared(int s, longint line);
    int idx;
    int rline;
    idx   = rank_of(s, int'(line >> HF_RANK_LINE_W));
    rline = int'(line & (RankLines - 1));
    stored_spared[idx].delete(rline);
  endfunction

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
        check(rline >= int'(watermark[s][job_rank]), $sformatf(
              "request line %0d below the watermark %0d", rline, watermark[s][job_rank]));
        // Distinct lines: a line may repeat only behind its own errored sequence
        foreach (pending[s][i]) begin
          check(pending[s][i].line != line, $sformatf("line %0d issued twice in flight", rline));
        end
        if (bg[s].revert) begin
          // Only a line stored spared above the line given up goes back to degraded
          check(rline > job_stop_line, $sformatf(
                "revert of line %0d, not above the line %0d given up", rline, job_stop_line));
          check(is_spared_stored(rank_of(s, job_rank), rline), $sformatf(
                "revert of line %0d, which is not stored spared", rline));
          check(lock_owner[s].exists(line) && wctx_state[s][lock_owner[s][line]] == WctxOkay,
                $sformatf("revert of line %0d without the lock of its sparing write", rline));
          revert_tries[s][line] = revert_tries[s].exists(line) ? revert_tries[s][line] + 1 : 1;
        end else begin
          check(!is_spared_stored(rank_of(s, job_rank), rline) || !lock_owner[s].exists(line),
                $sformatf("request line %0d already spared and held", rline));
          if (lock_owner[s].exists(line)) begin
            check(wctx_state[s][lock_owner[s][line]] == WctxError, $sformatf(
                  "line %0d issued while its OKAY sequence holds the lock", rline));
          end
        end
        wctx = free_wctx(s);
        wctx_state[s][wctx] = WctxBusy;
        wctx_line[s][wctx] = line;
        item.line = line;
        item.wctx = wctx;
        item.held_wctx = -1;
        item.revert = bg[s].revert;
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
        // The last lock of a line goes only once it reads in its stored layout, or once the
        // line has been reported lost after its last revert failed. A line lost in an earlier
        // pass reads in neither until it is stored spared again.
        if (other_holders(s, w, line) == 0 && lost_seen[s].exists(line)) begin
          if (lost_seen[s][line] == job_start) begin
            check(line_errors[s][line] == job_retries + 1 &&
                  revert_tries[s][line] == job_retries + 1, $sformatf(
                  "lost line %0d unlocked after %0d reverts and %0d error responses",
                  line & (RankLines - 1),
                  revert_tries[s][line],
                  line_errors[s][line]
                  ));
          end
        end else if (other_holders(s, w, line) == 0) begin
          check(reads_spared(s, r, int'(line & (RankLines - 1))) == is_spared_stored(
                rank_of(s, r), int'(line & (RankLines - 1))), $sformatf(
                "line %0d unlocked stored %0s with the watermark at %0d",
                line & (RankLines - 1),
                is_spared_stored(
                    rank_of(s, r), int'(line & (RankLines - 1))
                ) ? "spared" : "degraded",
                watermark[s][r]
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
        if (lost_seen[job_subch].exists(sub_line(job_rank, line))) continue;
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
      end else if (event_rec.kind == HF_EV_SPARE_LOST) begin
        longint line;
        int errors;
        job_lost_events++;
        line   = longint'(event_rec.info);
        errors = line_errors[job_subch].exists(line) ? line_errors[job_subch][line] : 0;
        // The lock of the sparing write is still held, and every revert has failed
        check(revert_fail[job_subch].exists(line), $sformatf(
              "lost event for line 0x%08x, whose reverts may succeed", line));
        check(locked(job_subch, job_rank, int'(line & (RankLines - 1))), $sformatf(
              "lost event for line 0x%08x after its lock was released", line));
        check(errors == job_retries + 1, $sformatf(
              "lost event for line 0x%08x after %0d error responses, expected %0d",
              line,
              errors,
              job_retries + 1
              ));
        check(!lost_seen[job_subch].exists(line), $sformatf("line 0x%08x lost twice", line));
        lost_seen[job_subch][line] = job_start;
      end else begin
        check(event_rec.kind == HF_EV_SPARE_DONE, $sformatf(
              "unexpected event kind %0d", event_rec.kind));
        job_done_events++;
      end
    end
  endtask

  // One clock cycle of the model
  task automatic step();
    @(negedge clk);
    cycle++;
    drive_inputs();
    #1;
    observe();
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
    job_reverts = 0;
    job_retries = int'(rt_cfg.spare_retry);
    job_lost_events = 0;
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
    check(job_lost_events == 0, $sformatf("%0d lost events in a finished pass", job_lost_events));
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
      check(!is_spared_stored(rank_of(s, r), job_end), "line at the limit was written");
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

  // Lines above the line given up whose sparing write-back succeeds and whose every revert
  // fails, so they end lost. The next stop job takes them.
  int lost_lines[$];

  // Run a rank with lines whose every write-back fails, and check it once it has stopped
  task automatic run_stop_job(string name, int s, int r, int dev, int limit_lines, int first_line,
                              int retries, int fail_lines[$], output int cycles);
    int stop_line;
    int errors;
    bit lost;
    rt_cfg.spare_retry = HF_SPARE_RETRY_W'(retries);
    stop_line = RankLines;
    foreach (fail_lines[i]) begin
      always_fail[s][sub_line(r, fail_lines[i])] = 1'b1;
      if (fail_lines[i] >= first_line && fail_lines[i] < limit_lines && fail_lines[i] < stop_line)
        stop_line = fail_lines[i];
    end
    foreach (lost_lines[i]) revert_fail[s][sub_line(r, lost_lines[i])] = 1'b1;
    start_job(name, s, r, dev, limit_lines, first_line);
    job_stop_line = stop_line;
    wait_end();
    cycles = cycle - job_start;
    check(job_stop_events == 1 && job_done_events == 0, $sformatf(
          "%0d stop and %0d done events in %0d cycles", job_stop_events, job_done_events, cycles));
    check(job_stop_info == stop_line, $sformatf(
          "stop event names line %0d, expected %0d", job_stop_info, stop_line));

    // Let the last unlocks leave, then every lock and context must be free
    for (int i = 0; i < 4; i++) step();
    job_active = 1'b0;
    check(lock_owner[s].size() == 0, $sformatf(
          "%0d line locks left after the stop", lock_owner[s].size()));
    check(used_wctx(s) == 0, $sformatf("%0d write contexts held after the stop", used_wctx(s)));
    check(pending[s].size() == 0, "sequences left after the stop");
    check(job_err_events == job_errors, $sformatf(
          "%0d error events for %0d error responses", job_err_events, job_errors));
    errors = line_errors[s].exists(sub_line(r, stop_line)) ?
        line_errors[s][sub_line(r, stop_line)] : 0;
    check(errors == retries + 1, $sformatf(
          "line %0d failed %0d times, expected %0d", stop_line, errors, retries + 1));
    check(!spared[s][r] && int'(watermark[s][r]) == stop_line, $sformatf(
          "watermark %0d, expected %0d", watermark[s][r], stop_line));
    check(stopped[s][r], "rank not reported stopped");
    check(busy == '0, "busy after the stop");

    // Each lost line was tried SPARE_RETRY + 1 times and reported once, before the stop
    check(job_lost_events == lost_lines.size(), $sformatf(
          "%0d lost events, expected %0d", job_lost_events, lost_lines.size()));
    foreach (lost_lines[i]) begin
      longint line;
      int tries;
      line  = sub_line(r, lost_lines[i]);
      tries = revert_tries[s].exists(line) ? revert_tries[s][line] : 0;
      check(lost_lines[i] > stop_line, "lost line not above the line given up");
      check(lost_seen[s].exists(line), $sformatf("no lost event for line %0d", lost_lines[i]));
      check(tries == retries + 1, $sformatf(
            "line %0d reverted %0d times, expected %0d", lost_lines[i], tries, retries + 1));
    end

    // Spared below the watermark, degraded from it on, except the lost lines still spared
    for (int line = first_line; line < job_end; line++) begin
      lost = lost_seen[s].exists(sub_line(r, line));
      check(is_spared_stored(rank_of(s, r), line) == (line < stop_line || lost), $sformatf(
            "line %0d stored %0s with the watermark at %0d",
            line,
            is_spared_stored(
                rank_of(s, r), line
            ) ? "spared" : "degraded",
            stop_line
            ));
    end
    $display(
        "[%0t] %s: stopped at line %0d after %0d cycles, %0d error responses, %0d lines written back degraded, %0d lost",
        $time, test_name, stop_line, cycles, job_errors, job_reverts, job_lost_events);
    rt_cfg.spare_retry = hf_default_rt_cfg(Cfg).spare_retry;
    lost_lines.delete();
  endtask

  // Lift every fault and restart the stopped ranks with one request. They run one at a time
  // and each goes on from its watermark, ahead of a start presented once the request is in.
  // spare_en drops while each rank runs, so the next one waits until this one is checked.
  task automatic restart_stopped(string name, int subchs[$], int ranks[$], int devs[$],
                                 int limit_lines, bit waiting_start);
    int waited;
    int found;
    int cycles;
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
      job_end = limit_lines;
      job_issued = 0;
      job_errors = 0;
      job_err_events = 0;
      job_done_events = 0;
      job_stop_events = 0;
      job_stop_line = RankLines;
      job_reverts = 0;
      job_retries = int'(rt_cfg.spare_retry);
      job_lost_events = 0;
      job_start = cycle;
      busy_unknown = 1'b0;
      check(!stopped[job_subch][job_rank], "stopped flag kept after the restart");
      rt_cfg.spare_en = 1'b0;
      wait_done();
      finish_job(cycles);
      rt_cfg.spare_en = 1'b1;
      busy_unknown = 1'b1;
      subchs.delete(found);
      ranks.delete(found);
      devs.delete(found);
    end
    busy_unknown = 1'b0;
  endtask

  task automatic set_port(int ready, int err, int lo, int hi, int depth);
    ready_pct  = ready;
    err_pct    = err;
    revert_err_pct = 0;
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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle  = 0;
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

    // Fail the slow line at the watermark once while the fast lines above it hold the reserve
    set_port(100, 0, 4, 60, 64);
    slow_every = 2 * InFlight;
    run_job("retry with the reserve held", 1, 2, 4, 16 * InFlight, 0, cycles);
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

    // A line that always fails stops the pass, and the OKAY lines above it go back to degraded
    set_port(100, 0, 5, 60, 64);
    run_stop_job("stop at one line", 1, 0, 2, 200, 0, 3, '{37}, cycles);

    // Two lines that always fail among random errors, reverts failing too: the lower one wins
    set_port(60, 5, 1, 80, 64);
    revert_err_pct = 20;
    run_stop_job("stop at the lower of two lines", 3, 1, 5, 200, 0, 8, '{73, 70}, cycles);

    // One restart request resumes both ranks ahead of a waiting start
    spare.subch = 5;
    spare.rank  = 2;
    spare.dev   = 1;
    restart_stopped("restart", '{1, 3}, '{0, 1}, '{2, 5}, 200, 1'b1);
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
    run_stop_job("retry limit of zero", 4, 3, 7, 50, 0, 0, '{0}, cycles);
    for (int s = 0; s < Subch; s++) always_fail[s].delete();

    // A line written back OKAY whose every revert fails is given up and reported lost, its
    // lock is released and the pass stops. Fixed latency puts its OKAY ahead of the stop.
    set_port(100, 0, 20, 20, 64);
    lost_lines = '{12};
    run_stop_job("revert that always fails", 6, 2, 8, 60, 0, 2, '{10}, cycles);
    for (int s = 0; s < Subch; s++) begin
      always_fail[s].delete();
      revert_fail[s].delete();
    end
    set_port(70, 5, 5, 50, 64);
    run_job("start after a lost line", 6, 1, 3, 40, 0, cycles);

    // Without retries each revert is given up at its first error. A restart then resumes all
    // three stopped ranks at their watermarks and re-encodes the lost lines.
    set_port(100, 0, 20, 20, 64);
    lost_lines = '{13, 15};
    run_stop_job("reverts lost without retries", 0, 1, 6, 60, 0, 0, '{11}, cycles);
    for (int s = 0; s < Subch; s++) revert_fail[s].delete();
    set_port(80, 5, 5, 40, 64);
    restart_stopped("restart over lost lines", '{4, 6, 0}, '{3, 2, 1}, '{7, 8, 6}, 60, 1'b0);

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
        watermark == '0 && spared == '0 && busy == '0 && bg_valid == '0 && unlock_valid == '0 &&
          stopped == '0,
        "state left after reset");
    check(spare_ready, "not ready after reset");
    run_job("after reset", 2, 1, 6, 100, 0, cycles);

    // The end of a whole rank, entered near its last line
    test_name = "whole rank";
    begin
      logic [Subch*HF_RANKS-1:0][HF_RANK_LINE_W-1:0] marks;
      marks = u_dut.rank_mark_q;
      marks[rank_of(7, 3)] = HF_RANK_LINE_W'(RankLines - 200);
      force u_dut.rank_mark_q = marks;
      @(negedge clk);
      release u_dut.rank_mark_q;
      #1;
      check(u_dut.rank_mark_q == marks, "watermark not loaded");
    end
    pre_spared_below[rank_of(7, 3)] = RankLines - 200;
    last_mark[rank_of(7, 3)] = RankLines - 200;
    set_port(70, 10, 5, 60, 64);
    run_job("whole rank", 7, 3, 8, RankLines, RankLines - 200, cycles);

    $display("sparing: %0d cycles simulated", cycle);
    $display("test-sparing: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
