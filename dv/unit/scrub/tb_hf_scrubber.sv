// Scrubber testbench

module tb_hf_scrubber;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int Subch = int'(Cfg.NumSubch);
  localparam int DemandDepth = 8;

  // DUT connections
  logic clk;
  logic rst_n;
  hf_rt_cfg_t rt_cfg;
  logic [Subch-1:0] rec_valid;
  hf_corr_rec_t [Subch-1:0] rec;
  logic [Subch-1:0] bg_valid;
  hf_bg_req_t [Subch-1:0] bg;
  logic [Subch-1:0] bg_ready;
  logic [Subch-1:0] done_valid;
  hf_bg_done_t [Subch-1:0] done;
  logic [Subch-1:0][HF_SUB_LINE_W-1:0] patrol;
  logic [Subch-1:0][31:0] done_count;
  logic [Subch-1:0][31:0] written_count;
  logic [Subch-1:0][31:0] err_count;
  logic [Subch-1:0][31:0] drop_count;

  hf_scrubber #(
      .Cfg        (Cfg),
      .DemandDepth(DemandDepth)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rt_cfg_i       (rt_cfg),
      .rec_valid_i    (rec_valid),
      .rec_i          (rec),
      .bg_valid_o     (bg_valid),
      .bg_o           (bg),
      .bg_ready_i     (bg_ready),
      .done_valid_i   (done_valid),
      .done_i         (done),
      .patrol_o       (patrol),
      .done_count_o   (done_count),
      .written_count_o(written_count),
      .err_count_o    (err_count),
      .drop_count_o   (drop_count)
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

  // Port behaviour and the expected scrubber state per subchannel
  typedef struct {
    longint line;
    int due;
  } seq_t;

  int ready_pct;
  int rec_pct;
  int written_pct;
  int err_pct;
  int lat_min;
  int lat_max;
  int hot_lines;
  int cycle;

  seq_t pending[Subch][$];
  longint demand[Subch][$];
  longint last_push[Subch];
  longint next_patrol[Subch];
  bit prev_valid[Subch];
  bit prev_taken[Subch];
  int patrol_reads[Subch];
  int demand_reads[Subch];
  int exp_done[Subch];
  int exp_written[Subch];
  int exp_err[Subch];
  int exp_drop[Subch];
  bit rec_sent[Subch];
  bit prev_rt_en;
  hf_corr_rec_t rec_last[Subch];
  longint directed[Subch][$];
  int first_patrol[Subch];

  function automatic void model_reset();
    for (int s = 0; s < Subch; s++) begin
      pending[s].delete();
      demand[s].delete();
      last_push[s] = -1;
      next_patrol[s] = 0;
      prev_valid[s] = 1'b0;
      prev_taken[s] = 1'b0;
      patrol_reads[s] = 0;
      demand_reads[s] = 0;
      exp_done[s] = 0;
      exp_written[s] = 0;
      exp_err[s] = 0;
      exp_drop[s] = 0;
      rec_sent[s] = 1'b0;
      directed[s].delete();
      first_patrol[s] = -1;
    end
  endfunction

  // Random correction record, from a host read or another source
  function automatic hf_corr_rec_t random_rec();
    hf_corr_rec_t r;
    int kind;
    r = '0;
    kind = $urandom % 10;
    r.kind = (kind < 7) ? HF_KIND_HOST : hf_kind_e'(1 + kind % 3);
    r.demand = r.kind == HF_KIND_SCRUB && ($urandom % 2) == 0;
    r.host = HF_HOST_W'($urandom);
    r.line = (hot_lines > 0) ? HF_SUB_LINE_W'($urandom % hot_lines) : HF_SUB_LINE_W'($urandom);
    case ($urandom % 4)
      0: r.uncorr = 1'b1;
      1: r.axi_err = 1'b1;
      default: begin
        r.dev_count[$urandom%HF_DEVICES] = HF_DEV_CNT_W'(1 + $urandom % 8);
        r.failed_only = ($urandom % 4) == 0;
      end
    endcase
    return r;
  endfunction

  // Corrected host read of one line
  function automatic hf_corr_rec_t host_rec(logic [HF_SUB_LINE_W-1:0] line);
    hf_corr_rec_t r;
    r = '0;
    r.kind = HF_KIND_HOST;
    r.host = HF_HOST_W'($urandom);
    r.line = line;
    r.dev_count[$urandom%HF_DEVICES] = HF_DEV_CNT_W'(1 + $urandom % 8);
    return r;
  endfunction

  // Inputs for the coming clock edge
  task automatic drive_inputs();
    for (int s = 0; s < Subch; s++) begin
      int due_idx[$];
      bg_ready[s] = ($urandom % 100) < ready_pct;
      rec_valid[s] = ($urandom % 100) < rec_pct;
      rec[s] = rec_valid[s] ? random_rec() : '0;
      if (directed[s].size() > 0) begin
        rec_valid[s] = 1'b1;
        rec[s] = host_rec(HF_SUB_LINE_W'(directed[s].pop_front()));
      end
      done_valid[s] = 1'b0;
      done[s] = '0;
      foreach (pending[s][i]) if (pending[s][i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() > 0) begin
        int pick;
        pick = due_idx[$urandom%due_idx.size()];
        done_valid[s] = 1'b1;
        done[s].kind = HF_KIND_SCRUB;
        done[s].line = HF_SUB_LINE_W'(pending[s][pick].line);
        done[s].wctx = HF_WCTX_W'($urandom);
        done[s].written = ($urandom % 100) < written_pct;
        done[s].err = done[s].written && ($urandom % 100) < err_pct;
        pending[s].delete(pick);
        exp_done[s]++;
        if (done[s].written) exp_written[s]++;
        if (done[s].err) exp_err[s]++;
      end
    end
  endtask

  // Compare a new request with the queue and the patrol pointer, then apply the records
  task automatic observe();
    for (int s = 0; s < Subch; s++) begin
      bit loaded;
      bit was_empty;
      bit was_full;
      longint tail;
      // A request appears after an empty or taken register
      loaded = bg_valid[s] && (!prev_valid[s] || prev_taken[s]);
      was_empty = demand[s].size() == 0;
      was_full = demand[s].size() == DemandDepth;
      tail = last_push[s];
      if (loaded) begin
        check(bg[s].kind == HF_KIND_SCRUB, "request kind");
        if (!was_empty) begin
          check(longint'(bg[s].line) == demand[s][0], $sformatf(
                "subchannel %0d request 0x%08x, expected demand line 0x%08x",
                s,
                bg[s].line,
                demand[s][0]
                ));
          check(bg[s].demand, $sformatf("subchannel %0d demand read without the demand flag", s));
          void'(demand[s].pop_front());
          demand_reads[s]++;
        end else begin
          check(longint'(bg[s].line) == next_patrol[s], $sformatf(
                "subchannel %0d request 0x%08x, expected patrol line 0x%08x",
                s,
                bg[s].line,
                next_patrol[s]
                ));
          check(!bg[s].demand, $sformatf("subchannel %0d patrol read with the demand flag", s));
          check(rt_cfg.scrub_en || prev_rt_en, "patrol read while disabled");
          next_patrol[s] = (next_patrol[s] + 1) & 64'hffff_ffff;
          patrol_reads[s]++;
          if (first_patrol[s] < 0) first_patrol[s] = cycle;
        end
      end
      // The record of the last edge, against the queue before that edge
      if (rec_sent[s] && rec_last[s].kind == HF_KIND_HOST && !rec_last[s].failed_only) begin
        if (!(!was_empty && tail == longint'(rec_last[s].line))) begin
          if (was_full) begin
            exp_drop[s]++;
          end else begin
            demand[s].push_back(longint'(rec_last[s].line));
            last_push[s] = longint'(rec_last[s].line);
          end
        end
      end
      check(patrol[s] == HF_SUB_LINE_W'(next_patrol[s]), $sformatf(
            "subchannel %0d patrol position 0x%08x, expected 0x%08x", s, patrol[s], next_patrol[s]
            ));
    end
  endtask

  // Note the handshakes of the coming edge
  task automatic note_edge();
    for (int s = 0; s < Subch; s++) begin
      if (bg_valid[s] && bg_ready[s]) begin
        seq_t item;
        item.line = longint'(bg[s].line);
        item.due  = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
        pending[s].push_back(item);
      end
      prev_valid[s] = bg_valid[s];
      prev_taken[s] = bg_valid[s] && bg_ready[s];
      rec_sent[s]   = rec_valid[s];
      rec_last[s]   = rec[s];
    end
    prev_rt_en = rt_cfg.scrub_en;
  endtask

  // One clock cycle: settle the outputs of the last edge, check them, drive the next inputs
  task automatic step();
    @(negedge clk);
    cycle++;
    observe();
    drive_inputs();
    #1;
    note_edge();
  endtask

  task automatic set_port(int ready, int records, int lo, int hi);
    ready_pct = ready;
    rec_pct   = records;
    lat_min   = lo;
    lat_max   = hi;
  endtask

  task automatic set_scrub(bit enable, int interval);
    rt_cfg.scrub_en = enable;
    rt_cfg.scrub_interval = HF_PERIOD_W'(interval);
  endtask

  // Stop new work, let every sequence finish and compare the counters
  task automatic drain_and_check();
    int saved_ready;
    saved_ready = ready_pct;
    rec_pct = 0;
    set_scrub(1'b0, int'(rt_cfg.scrub_interval));
    ready_pct = 100;
    for (int i = 0; i < 4000; i++) begin
      bit busy;
      step();
      busy = 1'b0;
      for (int s = 0; s < Subch; s++) begin
        if (pending[s].size() > 0 || demand[s].size() > 0 || bg_valid[s]) busy = 1'b1;
      end
      if (!busy) break;
    end
    step();
    for (int s = 0; s < Subch; s++) begin
      check(pending[s].size() == 0 && demand[s].size() == 0 && !bg_valid[s], $sformatf(
            "subchannel %0d not drained", s));
      check(done_count[s] == 32'(exp_done[s]), $sformatf(
            "subchannel %0d done count %0d, expected %0d", s, done_count[s], exp_done[s]));
      check(written_count[s] == 32'(exp_written[s]), $sformatf(
            "subchannel %0d written count %0d, expected %0d", s, written_count[s], exp_written[s]));
      check(err_count[s] == 32'(exp_err[s]), $sformatf(
            "subchannel %0d error count %0d, expected %0d", s, err_count[s], exp_err[s]));
      check(drop_count[s] == 32'(exp_drop[s]), $sformatf(
            "subchannel %0d drop count %0d, expected %0d", s, drop_count[s], exp_drop[s]));
    end
    ready_pct = saved_ready;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rec_valid = '0;
    rec = '0;
    bg_ready = '0;
    done_valid = '0;
    done = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    prev_rt_en = rt_cfg.scrub_en;
  endtask

  // Patrol reads in a window at a port that is always ready
  task automatic test_patrol_rate(int interval, int cycles);
    int start[Subch];
    test_name = $sformatf("patrol every %0d cycles", interval);
    set_port(100, 0, 5, 30);
    set_scrub(1'b1, interval);
    for (int i = 0; i < 2 * interval + 4; i++) step();
    foreach (start[s]) start[s] = patrol_reads[s];
    for (int i = 0; i < cycles; i++) step();
    for (int s = 0; s < Subch; s++) begin
      int reads;
      int expect_reads;
      reads = patrol_reads[s] - start[s];
      expect_reads = cycles / ((interval == 0) ? 1 : interval);
      check(reads >= expect_reads - 1 && reads <= expect_reads + 1, $sformatf(
            "subchannel %0d: %0d patrol reads in %0d cycles, expected %0d",
            s,
            reads,
            cycles,
            expect_reads
            ));
    end
    $display("[%0t] %s: %0d patrol reads on subchannel 0 in %0d cycles", $time, test_name,
             patrol_reads[0] - start[0], cycles);
    drain_and_check();
  endtask

  // Check the first patrol read after the count restarts. The request
  // register puts a due read on the port one cycle after it falls due.
  task automatic expect_first_patrol(int start, int interval, string when);
    int due_cycle;
    due_cycle = start + ((interval == 0) ? 1 : interval) + 1;
    while (cycle < due_cycle + 2) step();
    for (int s = 0; s < Subch; s++) begin
      check(first_patrol[s] == due_cycle, $sformatf(
            "subchannel %0d: first patrol read %s in cycle %0d, expected %0d",
            s,
            when,
            first_patrol[s] - start,
            due_cycle - start
            ));
    end
    $display("[%0t] %s: patrol reads start %s in cycle %0d", $time, test_name, when,
             first_patrol[0] - start);
  endtask

  // First patrol read after reset and after scrub_en is set again
  task automatic test_patrol_start(int interval, int restart_interval, int pause);
    int start;
    test_name = $sformatf("patrol start at %0d and %0d", interval, restart_interval);
    set_port(100, 0, 5, 30);
    set_scrub(1'b1, interval);

    // Leave reset with the patrol enabled
    do_reset();
    start = cycle;
    expect_first_patrol(start, interval, "after reset");

    // Pause in the middle of an interval
    for (int i = 0; i < interval / 2; i++) step();
    set_scrub(1'b0, interval);
    for (int i = 0; i < pause; i++) step();

    // Enable again, possibly with another interval
    foreach (first_patrol[s]) first_patrol[s] = -1;
    set_scrub(1'b1, restart_interval);
    start = cycle;
    expect_first_patrol(start, restart_interval, "after enable");
    drain_and_check();
  endtask

  // Send one host record per subchannel, then compare the drop counters
  task automatic send_records(longint base[Subch], int offset);
    foreach (base[s]) directed[s].push_back(base[s] + longint'(offset));
    step();
    step();
    for (int s = 0; s < Subch; s++) begin
      check(drop_count[s] == 32'(exp_drop[s]), $sformatf(
            "subchannel %0d line +%0d: drop count %0d, expected %0d",
            s,
            offset,
            drop_count[s],
            exp_drop[s]
            ));
    end
  endtask

  // Repeats, older lines and new lines against a full demand queue
  task automatic test_full_repeat();
    longint base[Subch];
    int start_drop[Subch];
    test_name = "records at a full queue";
    set_port(0, 0, 1, 30);
    set_scrub(1'b0, int'(rt_cfg.scrub_interval));

    // Fill the request register and the queue with distinct lines
    foreach (base[s]) begin
      base[s] = longint'($urandom) & 64'hffff_ff00;
      for (int k = 0; k <= DemandDepth; k++) directed[s].push_back(base[s] + longint'(k));
    end
    for (int i = 0; i < DemandDepth + 4; i++) step();
    for (int s = 0; s < Subch; s++) begin
      check(demand[s].size() == DemandDepth, $sformatf("subchannel %0d queue not full", s));
      start_drop[s] = exp_drop[s];
    end

    // Merge two repeats of the last line, then drop a new line
    send_records(base, DemandDepth);
    send_records(base, DemandDepth);
    send_records(base, DemandDepth + 1);

    // Merge the last line again, then drop an older queued line and the line in the register
    send_records(base, DemandDepth);
    send_records(base, 3);
    send_records(base, 0);

    // Make sure the sequence reached every case
    for (int s = 0; s < Subch; s++) begin
      check(exp_drop[s] - start_drop[s] == 3, $sformatf(
            "subchannel %0d: model dropped %0d records, the sequence needs 3",
            s,
            exp_drop[s] - start_drop[s]
            ));
    end
    $display("[%0t] %s: subchannel 0 drop count %0d, %0d records dropped", $time, test_name,
             drop_count[0], exp_drop[0] - start_drop[0]);
    drain_and_check();
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    rt_cfg = hf_default_rt_cfg(Cfg);
    written_pct = 50;
    err_pct = 10;
    hot_lines = 0;
    set_port(100, 0, 5, 30);
    do_reset();
    $display("scrub: seed %0d", seed);

    // Patrol rate at several intervals
    test_patrol_rate(10, 2000);
    test_patrol_rate(1, 500);
    test_patrol_rate(0, 300);
    test_patrol_rate(97, 5000);

    // A slow port never lets patrol reads pile up
    test_name = "slow port";
    set_port(20, 0, 1, 40);
    set_scrub(1'b1, 3);
    begin
      int start;
      start = patrol_reads[0];
      for (int i = 0; i < 3000; i++) step();
      check(patrol_reads[0] - start <= 3000 / 3 + 1, "patrol reads beyond the interval");
      $display("[%0t] %s: %0d patrol reads on subchannel 0 in 3000 cycles", $time, test_name,
               patrol_reads[0] - start);
    end
    drain_and_check();

    // Demand records, with drops at a slow port
    test_name = "demand storm";
    set_port(15, 70, 5, 60);
    set_scrub(1'b1, 5);
    for (int i = 0; i < 4000; i++) step();
    $display("[%0t] %s: subchannel 0 %0d demand and %0d patrol reads, %0d records dropped", $time,
             test_name, demand_reads[0], patrol_reads[0], exp_drop[0]);
    check(exp_drop[0] > 0, "storm dropped no record");
    drain_and_check();

    // Demand reads with the patrol disabled, and repeats of a hot line
    test_name = "demand only";
    set_port(60, 40, 1, 30);
    set_scrub(1'b0, 5);
    hot_lines = 3;
    for (int i = 0; i < 3000; i++) step();
    hot_lines = 0;
    check(demand_reads[0] > 0, "no demand read");
    drain_and_check();

    // Patrol switched on and off under demand traffic
    test_name = "patrol on and off";
    set_port(50, 20, 1, 50);
    for (int round = 0; round < 10; round++) begin
      set_scrub(round % 2 == 0, 1 + $urandom % 20);
      rec_pct = 20;
      for (int i = 0; i < 400; i++) step();
    end
    drain_and_check();

    // Records that meet a full queue
    test_full_repeat();

    // First patrol read after reset and after enabling
    test_patrol_start(7, 7, 3);
    test_patrol_start(40, 13, 1);
    test_patrol_start(97, 97, 20);
    test_patrol_start(2, 1, 5);
    test_patrol_start(3 + $urandom % 60, 2 + $urandom % 60, 1 + $urandom % 30);

    // Reset in mid-traffic, then traffic again
    test_name = "reset";
    set_port(50, 30, 1, 50);
    set_scrub(1'b1, 2);
    for (int i = 0; i < 700; i++) step();
    do_reset();
    #1;
    for (int s = 0; s < Subch; s++) begin
      check(
          !bg_valid[s] && patrol[s] == '0 && done_count[s] == '0 && written_count[s] == '0 &&
            err_count[s] == '0 && drop_count[s] == '0,
          $sformatf("subchannel %0d state left after reset", s));
    end
    for (int i = 0; i < 1500; i++) step();
    drain_and_check();

    $display("scrub: %0d cycles simulated", cycle);
    $display("test-scrub: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
