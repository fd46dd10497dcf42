// Arbiter checker against a pointer model

module prim_arb_check #(
    parameter int unsigned N = 4,
    parameter bit Weighted = 1'b0,
    parameter int unsigned WeightW = 4,
    parameter int unsigned Cycles = 20000,
    parameter logic [63:0] Seed = 64'h1
) (
    input logic clk_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic [N-1:0] req;
  logic [N-1:0][WeightW-1:0] weight;
  logic take;
  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic valid;

  int passed;
  int failed;
  bit done;
  logic [63:0] rng;

  // Model state
  int unsigned ptr;
  int unsigned holder;
  int unsigned run;
  bit run_active;

  if (Weighted) begin : gen_wrr
    hf_wrr_arb #(
        .N      (N),
        .WeightW(WeightW)
    ) u_dut (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (req),
        .weight_i (weight),
        .take_i   (take),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .valid_o  (valid)
    );
  end else begin : gen_rr
    hf_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (req),
        .take_i   (take),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .valid_o  (valid)
    );
  end

  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("prim_arb: %s N %0d %s mismatch at %0t", Weighted ? "wrr" : "rr", N, what, $time);
      end
    end
  endtask

  function automatic int unsigned limit_of(int unsigned idx);
    return (weight[idx] == '0) ? 1 : int'(weight[idx]);
  endfunction

  // Scan from the pointer for the next requester
  function automatic int model_winner();
    for (int unsigned step = 0; step < N; step++) begin
      int unsigned idx;
      idx = ptr + step;
      if (idx >= N) idx -= N;
      if (req[idx]) return int'(idx);
    end
    return -1;
  endfunction

  task automatic model_reset();
    ptr = 0;
    holder = 0;
    run = 0;
    run_active = 1'b0;
  endtask

  task automatic model_take(input int unsigned winner);
    int unsigned used;
    used = (Weighted && run_active && holder == winner) ? run + 1 : 1;
    if (!Weighted || used >= limit_of(winner)) begin
      ptr = (winner + 1 == N) ? 0 : winner + 1;
      run_active = 1'b0;
    end else begin
      ptr = winner;
      holder = winner;
      run = used;
      run_active = 1'b1;
    end
  endtask

  // Compare grant outputs with the model
  task automatic check_grant();
    int winner;
    winner = model_winner();
    check(valid == (winner >= 0), "valid");
    if (winner >= 0) begin
      check(int'(gnt_idx) == winner, "index");
      check(gnt == N'(1) << winner, "grant");
    end else begin
      check(gnt == '0, "idle grant");
    end
  endtask

  // Count grants with every input requesting and every grant taken
  task automatic run_saturated(input int unsigned rounds);
    int unsigned grants[N];
    int unsigned round_len;
    round_len = 0;
    for (int unsigned i = 0; i < N; i++) begin
      grants[i] = 0;
      round_len += Weighted ? limit_of(i) : 1;
    end
    req = '1;
    for (int unsigned cycle = 0; cycle < rounds * round_len; cycle++) begin
      take = 1'b1;
      #1;
      grants[gnt_idx]++;
      @(negedge clk_i);
    end
    for (int unsigned i = 0; i < N; i++) begin
      check(grants[i] == rounds * (Weighted ? limit_of(i) : 1), "saturated share");
    end
  endtask

  initial begin
    int unsigned take_pct;
    int unsigned wait_grants[N];
    int unsigned wait_bound;
    rng = Seed;
    passed = 0;
    failed = 0;
    done = 1'b0;
    rst_n = 1'b0;
    req = '0;
    take = 1'b0;
    for (int unsigned i = 0; i < N; i++) weight[i] = WeightW'(next_rand());
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    // Check the share of each requester under full load
    run_saturated(5);
    @(negedge clk_i);
    rst_n = 1'b0;
    take  = 1'b0;
    @(negedge clk_i);
    rst_n = 1'b1;
    model_reset();
    $display("prim_arb: %s N %0d saturated share checked", Weighted ? "wrr" : "rr", N);

    // Random requests and takes, checking every cycle
    for (int unsigned i = 0; i < N; i++) begin
      wait_grants[i] = 0;
    end
    wait_bound = 0;
    for (int unsigned i = 0; i < N; i++) wait_bound += Weighted ? 1 << WeightW : 1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      int winner;
      if (cycle % 1000 == 0) begin
        for (int unsigned i = 0; i < N; i++) weight[i] = WeightW'(next_rand());
      end
      take_pct = ((cycle / 500) % 2 == 0) ? 90 : 40;
      for (int unsigned i = 0; i < N; i++) begin
        // Hold a request until granted most of the time, as a client would
        if (req[i] && (next_rand() % 100) < 90) continue;
        req[i] = (next_rand() % 100) < 50;
        if (!req[i]) wait_grants[i] = 0;
      end
      #1;
      check_grant();
      winner = model_winner();
      take   = valid && ((next_rand() % 100) < take_pct);
      if (take && winner >= 0) begin
        // Count grants to others while each requester waits
        for (int unsigned i = 0; i < N; i++) begin
          if (int'(i) == winner) wait_grants[i] = 0;
          else if (req[i]) wait_grants[i]++;
          check(wait_grants[i] < wait_bound, "starvation bound");
        end
        model_take(winner);
      end
      @(negedge clk_i);
    end

    // Reset in mid-traffic and check the pointer returns to zero
    req   = '1;
    take  = 1'b0;
    rst_n = 1'b0;
    @(negedge clk_i);
    rst_n = 1'b1;
    model_reset();
    #1;
    check_grant();
    check(gnt_idx == '0, "reset pointer");
    req = '0;

    $display("prim_arb: %s N %0d done, %0d checks, %0d failed", Weighted ? "wrr" : "rr", N,
             passed + failed, failed);
    done = 1'b1;
  end

endmodule
