// FIFO unit test

module prim_fifo_tb;

  logic clk;

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  prim_fifo_check #(
      .Depth(1),
      .Seed (64'h0123_4567_89ab_cdef)
  ) u_depth1 (
      .clk_i(clk)
  );

  prim_fifo_check #(
      .Depth(3),
      .Seed (64'h2468_ace0_1357_9bdf)
  ) u_depth3 (
      .clk_i(clk)
  );

  prim_fifo_check #(
      .Depth(8),
      .Seed (64'h0f1e_2d3c_4b5a_6978)
  ) u_depth8 (
      .clk_i(clk)
  );

  // Sum the checkers once all are done
  initial begin
    int passed;
    int failed;
    wait (u_depth1.done && u_depth3.done && u_depth8.done);
    passed = u_depth1.passed + u_depth3.passed + u_depth8.passed;
    failed = u_depth1.failed + u_depth3.failed + u_depth8.failed;
    $display("prim_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "prim_fifo failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #10ms;
    $display("prim_fifo: 0 passed, 1 failed");
    $fatal(1, "prim_fifo timed out");
  end

endmodule
