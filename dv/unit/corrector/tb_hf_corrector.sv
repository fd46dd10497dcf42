// Corrector unit testbench

module tb_hf_corrector;
  import hf_pkg::*;

  typedef logic [31:0] meta_t;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int LatencyLimit = 48;
  localparam real RateTarget = 0.25;
  localparam longint DrainLimit = 2000;
  localparam longint ReportLines = 100000;
  localparam real TailLimit = 1e-6;

  // Stimulus classes of the DPI side
  localparam int CatVector = 0;
  localparam int CatSingle = 1;
  localparam int CatDevice = 2;
  localparam int CatScatter = 3;
  localparam int CatDegraded = 4;
  localparam int CatSpared = 5;
  localparam int CatTwoNormal = 6;
  localparam int CatTwoErasure = 7;
  localparam int CatMixed = 8;
  localparam int CatCount = 9;

  // Counters of the DPI side
  localparam int StLines = 0;
  localparam int StRedraws = 1;
  localparam int StModelCorrect = 2;
  localparam int StModelUncorr = 3;
  localparam int StModelMiscorrect = 4;
  localparam int StRtlCorrect = 5;
  localparam int StRtlUncorr = 6;
  localparam int StRtlMiscorrect = 7;
  localparam int StMismatch = 8;
  localparam int StModelWrong = 9;

  import "DPI-C" function void corr_init(input int seed);
  import "DPI-C" function int corr_load_vectors(input string path);
  import "DPI-C" function int corr_make(
    input int id,
    input int category,
    input int arg,
    output bit [HF_DATA_W-1:0] data,
    output bit [HF_CHECK_W-1:0] check,
    output bit [HF_CHECK_W-1:0] remainder,
    output int mode,
    output int dev
  );
  import "DPI-C" function int corr_check(
    input int id,
    input bit [HF_DATA_W-1:0] data,
    input int uncorr,
    input bit [HF_DEVICES*HF_DEV_CNT_W-1:0] counts,
    input int failed_only
  );
  import "DPI-C" function void corr_forget(input int id);
  import "DPI-C" function longint corr_stat(
    input int category,
    input int which
  );
  import "DPI-C" function real corr_theory(input int erased_devices);
  import "DPI-C" function real corr_tail(
    input real mean,
    input longint observed,
    input int upper
  );

  logic clk;
  logic rst_ni;

  logic in_valid;
  logic in_ready;
  logic [HF_DATA_W-1:0] in_data;
  logic [HF_CHECK_W-1:0] in_check;
  logic [HF_CHECK_W-1:0] in_remainder;
  hf_layout_t in_layout;
  meta_t in_meta;
  logic out_valid;
  logic out_ready;
  logic [HF_DATA_W-1:0] out_data;
  logic out_uncorr;
  logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] out_dev_count;
  logic out_failed_only;
  meta_t out_meta;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hf_corrector #(
      .Cfg   (Cfg),
      .meta_t(meta_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid),
      .in_ready_o       (in_ready),
      .in_data_i        (in_data),
      .in_check_i       (in_check),
      .in_remainder_i   (in_remainder),
      .in_layout_i      (in_layout),
      .in_meta_i        (in_meta),
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready),
      .out_data_o       (out_data),
      .out_uncorr_o     (out_uncorr),
      .out_dev_count_o  (out_dev_count),
      .out_failed_only_o(out_failed_only),
      .out_meta_o       (out_meta)
  );

  // Run state
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  logic [63:0] rng = 64'h1;
  int next_id = 0;

  // Line in flight, accepted but not yet delivered
  typedef struct {
    int     id;
    longint accepted;
    bit     stalled;
  } flight_t;
  flight_t flight_q[$];

  // Phase knobs
  int category;
  int arg_base;
  int arg_span;
  int interval;
  int gap_pct;
  int ready_pct;
  bit check_latency;

  // Phase measurements
  longint offered;
  longint accepted_lines;
  longint delivered;
  longint wait_cycles;
  longint phase_start;
  longint first_accept;
  longint last_accept;
  longint last_progress;
  int worst_latency;
  int worst_stalled_latency;
  longint latency_sum;
  longint unstalled;

  // Pending input and the output seen in the previous cycle
  bit have_line;
  longint last_offer;
  bit prev_stall;
  logic [HF_DATA_W-1:0] prev_data;
  logic prev_uncorr;
  logic [HF_DEVICES*HF_DEV_CNT_W-1:0] prev_counts;
  logic prev_failed_only;
  meta_t prev_meta;
  int overall_worst = 0;

  function automatic void fail(string msg);
    failed++;
    if (printed < 30) $display("[%0d] ERROR %s", cycle, msg);
    printed++;
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Draw from a xorshift generator
  function automatic logic [63:0] rng_next();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int rng_below(int bound);
    logic [63:0] value = rng_next();
    return int'({32'b0, value[62:31]} % 64'(bound));
  endfunction

  function automatic void idle_inputs();
    in_valid = 1'b0;
    in_data = '0;
    in_check = '0;
    in_remainder = '0;
    in_layout = '{mode: HF_LAYOUT_NORMAL, dev: '0};
    in_meta = '0;
    out_ready = 1'b1;
    have_line = 1'b0;
    prev_stall = 1'b0;
  endfunction

  // Fetch the next line of the phase from the reference side
  function automatic void load_line();
    bit [HF_DATA_W-1:0] data;
    bit [HF_CHECK_W-1:0] check_bytes;
    bit [HF_CHECK_W-1:0] remainder;
    int mode;
    int dev;
    int arg;
    arg = arg_base + ((arg_span > 1) ? int'(offered % longint'(arg_span)) : 0);
    if (corr_make(next_id, category, arg, data, check_bytes, remainder, mode, dev) != 0) begin
      fail($sformatf("no stimulus for class %0d argument %0d", category, arg));
      $finish;
    end
    in_data = data;
    in_check = check_bytes;
    in_remainder = remainder;
    in_layout.mode = hf_layout_mode_e'(mode);
    in_layout.dev = HF_DEV_W'(dev);
    in_meta = meta_t'(next_id);
    next_id++;
    offered++;
  endfunction

  // Drive one cycle after the falling edge
  function automatic void drive(longint lines);
    if (!have_line && offered < lines && cycle - last_offer >= longint'(interval) &&
        rng_below(100) >= gap_pct) begin
      load_line();
      have_line  = 1'b1;
      last_offer = cycle;
    end
    in_valid  = have_line;
    out_ready = (rng_below(100) < ready_pct);
  endfunction

  // Observe the handshakes that the next rising edge will take
  function automatic void observe();
    flight_t item;
    int latency;

    // Hold the output stable while it is stalled
    if (prev_stall) begin
      check(out_valid, "out_valid dropped while stalled");
      check(out_meta == prev_meta && out_data == prev_data && out_uncorr == prev_uncorr &&
            out_dev_count == prev_counts && out_failed_only == prev_failed_only,
            "output changed while stalled");
    end
    prev_stall = out_valid && !out_ready;
    prev_meta = out_meta;
    prev_data = out_data;
    prev_uncorr = out_uncorr;
    prev_counts = out_dev_count;
    prev_failed_only = out_failed_only;

    // A stall marks every line in flight, because it delays them all
    if (!out_ready) begin
      foreach (flight_q[i]) flight_q[i].stalled = 1'b1;
    end

    if (in_valid && !in_ready) wait_cycles++;
    if (in_valid && in_ready) begin
      flight_q.push_back('{id: int'(in_meta), accepted: cycle, stalled: !out_ready});
      accepted_lines++;
      if (accepted_lines == 1) first_accept = cycle;
      last_accept = cycle;
      last_progress = cycle;
      have_line   = 1'b0;
    end

    if (out_valid && out_ready) begin
      if (flight_q.size() == 0) begin
        fail($sformatf("output meta %0d with no line in flight", out_meta));
      end else begin
        item = flight_q.pop_front();
        latency = int'(cycle - item.accepted);
        if (out_meta != meta_t'(item.id)) begin
          fail($sformatf("output meta %0d out of order, expected %0d", out_meta, item.id));
        end else if (corr_check(item.id, out_data, int'(out_uncorr), out_dev_count,
                                int'(out_failed_only)) != 0) begin
          fail($sformatf("line %0d differs from the reference", item.id));
        end else begin
          passed++;
        end
        if (item.stalled) begin
          if (latency > worst_stalled_latency) worst_stalled_latency = latency;
        end else begin
          if (latency > worst_latency) worst_latency = latency;
          latency_sum += longint'(latency);
          unstalled++;
          if (check_latency && latency > LatencyLimit) begin
            fail($sformatf("line %0d took %0d cycles", item.id, latency));
          end
        end
        delivered++;
        last_progress = cycle;
      end
    end
  endfunction

  task automatic step(longint lines);
    @(negedge clk);
    drive(lines);
    #1;
    observe();
    cycle++;
  endtask

  task automatic run_phase(string name, int cat, int base, int span, longint lines, int every,
                           int gaps, int ready, bit latency_checked = 1'b1,
                           longint stop_after = 0);
    int start_failed;
    real rate;
    category = cat;
    arg_base = base;
    arg_span = span;
    interval = every;
    gap_pct = gaps;
    ready_pct = ready;
    check_latency = latency_checked;
    offered = 0;
    accepted_lines = 0;
    delivered = 0;
    wait_cycles = 0;
    worst_latency = 0;
    worst_stalled_latency = 0;
    latency_sum = 0;
    unstalled = 0;
    last_offer = cycle - 64;
    phase_start = cycle;
    last_progress = cycle;
    start_failed = failed;

    while (delivered < lines) begin
      step(lines);
      if (delivered > 0 && delivered % ReportLines == 0 && out_valid && out_ready) begin
        $display("[%0d] %s: %0d of %0d lines, %0d failed", cycle, name, delivered, lines, failed);
      end
      if (stop_after > 0 && cycle - phase_start >= stop_after) break;
      if (cycle - last_progress > DrainLimit) begin
        fail($sformatf("%s: no handshake for %0d cycles with %0d lines in flight", name,
                       DrainLimit, flight_q.size()));
        flight_q.delete();
        break;
      end
      if (offered >= lines && !have_line && flight_q.size() == 0) break;
    end

    rate = (accepted_lines > 1) ?
        real'(accepted_lines - 1) / real'(last_accept - first_accept) : 0.0;
    if (worst_latency > overall_worst && check_latency) overall_worst = worst_latency;
    $display("%s: %0d lines, accept rate %.3f, %0d cycles on in_ready low, latency worst %0d mean %.1f, stalled worst %0d",
             name, delivered, rate, wait_cycles, worst_latency,
             (unstalled > 0) ? real'(latency_sum) / real'(unstalled) : 0.0, worst_stalled_latency);
    if (stop_after == 0) begin
      check(delivered == lines, $sformatf("%s: %0d of %0d lines delivered", name, delivered, lines
            ));
    end
    if (failed != start_failed) $display("%s: %0d failures", name, failed - start_failed);
  endtask

  // Print the outcome counts of one class
  function automatic void report(string name, int cat);
    $display("%s: model %0d corrected %0d uncorrectable %0d miscorrected, design %0d/%0d/%0d",
             name, corr_stat(cat, StModelCorrect), corr_stat(cat, StModelUncorr),
             corr_stat(cat, StModelMiscorrect), corr_stat(cat, StRtlCorrect),
             corr_stat(cat, StRtlUncorr), corr_stat(cat, StRtlMiscorrect));
    check(corr_stat(cat, StModelWrong) == 0, $sformatf(
          "%s: %0d lines where the C codec is wrong", name, corr_stat(cat, StModelWrong)));
    check(corr_stat(cat, StMismatch) == 0, $sformatf(
          "%s: %0d lines where the design differs from the reference", name, corr_stat(
          cat, StMismatch)));
  endfunction

  // Lines within capability must all come back as sent
  function automatic void expect_all_corrected(string name, int cat);
    report(name, cat);
    check(corr_stat(cat, StRtlCorrect) == corr_stat(cat, StLines), $sformatf(
          "%s: %0d of %0d lines corrected", name, corr_stat(cat, StRtlCorrect), corr_stat(
          cat, StLines)));
  endfunction

  // Compare miscorrections with the rate from theory
  function automatic void check_rate(string name, int cat, int erased);
    real theory = corr_theory(erased);
    longint trials = corr_stat(cat, StLines);
    longint seen = corr_stat(cat, StRtlMiscorrect);
    real mean = theory * real'(trials);
    real lower = corr_tail(mean, seen, 0);
    real upper = corr_tail(mean, seen, 1);
    report(name, cat);
    $display("%s: %0d miscorrections in %0d trials, %.3e measured, %.3e theory (%.2f expected)",
             name, seen, trials, real'(seen) / real'(trials), theory, mean);
    $display("%s: Poisson tails %.3g below, %.3g above (limit %.0e)", name, lower, upper,
             TailLimit);
    check(lower > TailLimit && upper > TailLimit, $sformatf(
          "%s: miscorrection count %0d is off the theory", name, seen));
    check(corr_stat(cat, StRtlUncorr) == corr_stat(cat, StModelUncorr), $sformatf(
          "%s: %0d detected failures, reference %0d", name, corr_stat(cat, StRtlUncorr),
          corr_stat(cat, StModelUncorr)));
  endfunction

  // Reset with lines in flight and check that nothing is left over
  task automatic reset_in_flight();
    $display("[%0d] reset with %0d lines in flight", cycle, flight_q.size());
    @(negedge clk);
    rst_ni = 1'b0;
    foreach (flight_q[i]) corr_forget(flight_q[i].id);
    flight_q.delete();
    idle_inputs();
    repeat (4) begin
      @(negedge clk);
      #1;
      check(!out_valid, "out_valid during reset");
      cycle++;
    end
    rst_ni = 1'b1;
    repeat (40) begin
      @(negedge clk);
      #1;
      check(!out_valid, "out_valid after reset with nothing sent");
      cycle++;
    end
  endtask

  initial begin
    automatic int seed = 1;
    automatic string phases = "main";
    automatic string vector_path = "dv/tests/cases/corr_vectors.txt";
    automatic int num_vectors = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("phases=%s", phases));
    void'($value$plusargs("vectors=%s", vector_path));
    rng = {32'(seed) ^ 32'h9e37_79b9, 32'h7f4a_7c15};
    corr_init(seed);
    rst_ni = 1'b0;
    idle_inputs();
    $display("tb_hf_corrector: phases %s, seed %0d", phases, seed);

    // Leave the random start through the asynchronous reset
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    if (phases == "main") begin
      // Reference vectors from galois and reedsolo
      num_vectors = corr_load_vectors(vector_path);
      check(num_vectors > 0, $sformatf("corrector vectors from %s", vector_path));
      if (num_vectors > 0) begin
        run_phase("vectors", CatVector, 0, num_vectors, longint'(num_vectors), 4, 0, 100);
        expect_all_fail_or_match();
      end

      // Every single-symbol error
      run_phase("single", CatSingle, 0, 80 * 255, 80 * 255, 4, 0, 100);
      expect_all_corrected("single", CatSingle);

      // Every device, 1 to 8 symbols or whole-device garbage, devices in turn
      run_phase("device", CatDevice, 0, HF_DEVICES, 10000 * HF_DEVICES, 4, 10, 100);
      expect_all_corrected("device", CatDevice);

      run_phase("scatter", CatScatter, 0, 1, 20000, 4, 10, 100);
      expect_all_corrected("scatter", CatScatter);

      // Failed device with 0 to 4 further errors, every combination in turn
      run_phase("degraded", CatDegraded, 0, 5 * HF_DEVICES, 1000 * 5 * HF_DEVICES, 4, 10, 100);
      expect_all_corrected("degraded", CatDegraded);

      // Spared layout with 1 to 4 further errors
      run_phase("spared", CatSpared, 0, 4 * HF_DEVICES, 1000 * 4 * HF_DEVICES, 4, 10, 100);
      expect_all_corrected("spared", CatSpared);

      // Lines offered every cycle
      run_phase("saturated", CatMixed, 0, 1, 20000, 1, 0, 100);
      check(real'(accepted_lines - 1) / real'(last_accept - first_accept) >= RateTarget,
            "saturated accept rate below one line every 4 cycles");

      // Random gaps and output stalls at both rates
      run_phase("paced stalls", CatMixed, 0, 1, 20000, 4, 30, 70, 1'b0);
      run_phase("stalls", CatMixed, 0, 1, 30000, 1, 60, 70, 1'b0);

      // Reset with lines in flight, then start again
      run_phase("reset", CatMixed, 0, 1, 2000, 1, 0, 80, 1'b0, 600);
      reset_in_flight();
      run_phase("after reset", CatMixed, 0, 1, 5000, 2, 20, 90, 1'b0);
      report("mixed", CatMixed);
      $display("tb_hf_corrector: worst latency %0d cycles over the unstalled phases (limit %0d)",
               overall_worst, LatencyLimit);
    end else if (phases == "rate_normal") begin
      run_phase("two devices, normal", CatTwoNormal, 0, 1, 500000, 4, 0, 100);
      check_rate("two devices, normal", CatTwoNormal, 0);
    end else if (phases == "rate_erasure") begin
      run_phase("two devices, erasure", CatTwoErasure, 0, HF_DEVICES, 500000, 4, 0, 100);
      check_rate("two devices, erasure", CatTwoErasure, 1);
    end else begin
      fail($sformatf("unknown phases %s", phases));
    end

    $display("corr_%s: %0d passed, %0d failed", phases, passed, failed);
    $finish;
  end

  // Vectors may fail, decode to the recorded word, or miscorrect as recorded
  function automatic void expect_all_fail_or_match();
    report("vectors", CatVector);
    check(corr_stat(CatVector, StRtlCorrect) + corr_stat(CatVector, StRtlUncorr) == corr_stat(
          CatVector, StLines), "vectors: every line decoded as recorded or failed");
  endfunction

endmodule
