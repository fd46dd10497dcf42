// Find-first-set unit test

module prim_ffs_tb;

  prim_ffs_check #(.W(1)) u_w1 ();
  prim_ffs_check #(.W(5)) u_w5 ();
  prim_ffs_check #(.W(8)) u_w8 ();
  prim_ffs_check #(.W(12)) u_w12 ();

  prim_ffs_check #(
      .W            (128),
      .RandomVectors(20000),
      .Seed         (64'hfeed_beef_cafe_f00d)
  ) u_w128 ();

  prim_ffs_check #(
      .W            (100),
      .RandomVectors(10000),
      .Seed         (64'h0bad_5eed_0bad_5eed)
  ) u_w100 ();

  // Sum the checkers once all are done
  initial begin
    int passed;
    int failed;
    wait (u_w1.done && u_w5.done && u_w8.done && u_w12.done && u_w128.done && u_w100.done);
    passed = u_w1.passed + u_w5.passed + u_w8.passed + u_w12.passed + u_w128.passed + u_w100.passed;
    failed = u_w1.failed + u_w5.failed + u_w8.failed + u_w12.failed + u_w128.failed + u_w100.failed;
    $display("prim_ffs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "prim_ffs failed");
    $finish;
  end

endmodule
