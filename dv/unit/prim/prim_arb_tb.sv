// Round-robin and weighted arbiter unit test

module prim_arb_tb;

  logic clk;

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  prim_arb_check #(
      .N       (1),
      .Weighted(1'b0),
      .Seed    (64'h1111_2222_3333_4444)
  ) u_rr1 (
      .clk_i(clk)
  );

  prim_arb_check #(
      .N       (4),
      .Weighted(1'b0),
      .Seed    (64'h5555_6666_7777_8888)
  ) u_rr4 (
      .clk_i(clk)
  );

  prim_arb_check #(
      .N       (5),
      .Weighted(1'b0),
      .Seed    (64'h9999_aaaa_bbbb_cccc)
  ) u_rr5 (
      .clk_i(clk)
  );

  prim_arb_check #(
      .N       (8),
      .Weighted(1'b1),
      .WeightW (4),
      .Seed    (64'hdddd_eeee_ffff_0001)
  ) u_wrr8 (
      .clk_i(clk)
  );

  prim_arb_check #(
      .N       (3),
      .Weighted(1'b1),
      .WeightW (2),
      .Seed    (64'h1357_2468_1357_2468)
  ) u_wrr3 (
      .clk_i(clk)
  );

  // Sum the checkers once all are done
  initial begin
    int passed;
    int failed;
    wait (u_rr1.done && u_rr4.done && u_rr5.done && u_wrr8.done && u_wrr3.done);
    passed = u_rr1.passed + u_rr4.passed + u_rr5.passed + u_wrr8.passed + u_wrr3.passed;
    failed = u_rr1.failed + u_rr4.failed + u_rr5.failed + u_wrr8.failed + u_wrr3.failed;
    $display("prim_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "prim_arb failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #10ms;
    $display("prim_arb: 0 passed, 1 failed");
    $fatal(1, "prim_arb timed out");
  end

endmodule
