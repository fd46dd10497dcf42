// GF(2^8) function unit test

module prim_gf_tb;
  import hf_gf_pkg::*;

  int passed;
  int failed;

  // Reference tables built by repeated multiplication by alpha
  int unsigned ref_exp[255];
  int unsigned ref_log[256];

  task automatic check(input bit ok, input string what, input int unsigned a, input int unsigned b);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("prim_gf: %s mismatch for %02h %02h", what, a, b);
    end
  endtask

  function automatic int unsigned ref_mul(int unsigned a, int unsigned b);
    int unsigned log_sum;
    if (a == 0 || b == 0) return 0;
    log_sum = ref_log[a] + ref_log[b];
    if (log_sum >= 255) log_sum -= 255;
    return ref_exp[log_sum];
  endfunction

  initial begin
    int unsigned power;
    int unsigned seen  [256];
    passed = 0;
    failed = 0;

    // Build the tables and check alpha generates the whole group
    power  = 1;
    for (int unsigned i = 0; i < 256; i++) seen[i] = 0;
    for (int unsigned e = 0; e < 255; e++) begin
      ref_exp[e] = power;
      ref_log[power] = e;
      seen[power]++;
      power = power << 1;
      if (power >= 256) power = power ^ 32'h11d;
    end
    check(power == 1, "alpha order", 0, 0);
    for (int unsigned i = 1; i < 256; i++) check(seen[i] == 1, "alpha coverage", i, 0);
    check(ref_exp[8] == 32'h1d, "alpha^8", 0, 0);
    $display("prim_gf: reference tables built");

    // Compare the package tables and powers
    for (int unsigned e = 0; e < 256; e++) begin
      check(int'(GF_EXP[e]) == ref_exp[e%255], "exp table", e, 0);
      check(int'(gf_pow2(8'(e))) == ref_exp[e%255], "pow2", e, 0);
    end
    for (int unsigned a = 1; a < 256; a++) begin
      check(int'(GF_LOG[a]) == ref_log[a], "log table", a, 0);
    end
    $display("prim_gf: tables and powers checked");

    // Compare every product
    for (int unsigned a = 0; a < 256; a++) begin
      for (int unsigned b = 0; b < 256; b++) begin
        check(int'(gf_mul(8'(a), 8'(b))) == ref_mul(a, b), "mul", a, b);
      end
    end
    $display("prim_gf: all products checked");

    // Check every inverse
    check(gf_inv(8'h00) == 8'h00, "inv zero", 0, 0);
    for (int unsigned a = 1; a < 256; a++) begin
      check(gf_mul(gf_inv(8'(a)), 8'(a)) == 8'h01, "inv", a, 0);
      check(ref_mul(int'(gf_inv(8'(a))), a) == 1, "inv reference", a, 0);
    end
    $display("prim_gf: all inverses checked");

    $display("prim_gf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "prim_gf failed");
    $finish;
  end

endmodule
