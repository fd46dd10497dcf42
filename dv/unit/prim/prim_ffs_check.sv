// Find-first-set checker against a bit scan

module prim_ffs_check #(
    parameter int unsigned W = 8,
    parameter int unsigned RandomVectors = 0,
    parameter logic [63:0] Seed = 64'h1
);

  localparam int unsigned IdxW = (W > 1) ? $clog2(W) : 1;

  logic [W-1:0] in;
  logic valid;
  logic [IdxW-1:0] idx;
  logic [W-1:0] onehot;

  int passed;
  int failed;
  bit done;
  logic [63:0] rng;

  hf_ffs #(
      .W(W)
  ) u_dut (
      .in_i    (in),
      .valid_o (valid),
      .idx_o   (idx),
      .onehot_o(onehot)
  );

  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  // Apply one vector and compare with a scan from bit 0
  task automatic check_vector(input logic [W-1:0] vector);
    int lowest;
    in = vector;
    #1;
    lowest = -1;
    for (int i = W - 1; i >= 0; i--) begin
      if (vector[i]) lowest = i;
    end
    if (valid == (lowest >= 0) &&
        (lowest < 0 ? onehot == '0 : (int'(idx) == lowest && onehot == W'(1) << lowest))) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("prim_ffs: W %0d mismatch for %h", W, vector);
    end
  endtask

  // Draw a vector with a random number of low zeros
  function automatic logic [W-1:0] random_vector();
    logic [W-1:0] vector;
    int unsigned zeros;
    vector = '0;
    for (int unsigned word = 0; word < (W + 31) / 32; word++) begin
      vector = (vector << 32) | W'(next_rand());
    end
    zeros = next_rand() % (W + 1);
    for (int unsigned i = 0; i < W; i++) begin
      if (i < zeros) vector[i] = 1'b0;
    end
    return vector;
  endfunction

  initial begin
    int unsigned random_count;
    int unsigned exhaustive_count;
    random_count = RandomVectors;
    exhaustive_count = (W < 16) ? 1 << W : 0;
    rng = Seed;
    passed = 0;
    failed = 0;
    done = 1'b0;

    if (random_count == 0) begin
      for (int unsigned value = 0; value < exhaustive_count; value++) begin
        check_vector(W'(value));
      end
    end else begin
      check_vector('0);
      check_vector('1);
      for (int unsigned i = 0; i < W; i++) begin
        check_vector(W'(1) << i);
        check_vector(~(W'(1) << i));
        check_vector({W{1'b1}} << i);
      end
      for (int unsigned n = 0; n < random_count; n++) begin
        check_vector(random_vector());
      end
    end

    $display("prim_ffs: W %0d done, %0d checks, %0d failed", W, passed + failed, failed);
    done = 1'b1;
  end

endmodule
