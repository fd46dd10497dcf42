// RAM wrapper unit test

module prim_ram_tb;

  logic clk;

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam int unsigned NumChecks = 15;

  logic [NumChecks-1:0] done;

  // One-port configurations
  prim_ram_check #(
      .Depth(512),
      .Width(32),
      .OnePort(1'b1),
      .Seed(64'h11)
  ) u_1p_512x32 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(1024),
      .Width(13),
      .OnePort(1'b1),
      .Seed(64'h12)
  ) u_1p_1024x13 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(128),
      .Width(576),
      .OnePort(1'b1),
      .Seed(64'h13)
  ) u_1p_128x576 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(8192),
      .Width(13),
      .OnePort(1'b1),
      .Seed(64'h14)
  ) u_1p_8192x13 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(300),
      .Width(70),
      .OnePort(1'b1),
      .Seed(64'h15)
  ) u_1p_300x70 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(256),
      .Width(512),
      .OnePort(1'b1),
      .Seed(64'h16)
  ) u_1p_256x512 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(32),
      .Width(64),
      .OnePort(1'b1),
      .Seed(64'h17)
  ) u_1p_32x64 (
      .clk_i(clk)
  );

  // One-read one-write configurations
  prim_ram_check #(
      .Depth(128),
      .Width(576),
      .OnePort(1'b0),
      .Seed(64'h21)
  ) u_2p_128x576 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(128),
      .Width(512),
      .OnePort(1'b0),
      .Seed(64'h22)
  ) u_2p_128x512 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(512),
      .Width(32),
      .OnePort(1'b0),
      .Seed(64'h23)
  ) u_2p_512x32 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(1024),
      .Width(13),
      .OnePort(1'b0),
      .Seed(64'h24)
  ) u_2p_1024x13 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(200),
      .Width(70),
      .OnePort(1'b0),
      .Seed(64'h25)
  ) u_2p_200x70 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(64),
      .Width(100),
      .OnePort(1'b0),
      .Seed(64'h26)
  ) u_2p_64x100 (
      .clk_i(clk)
  );
  prim_ram_check #(
      .Depth(100),
      .Width(40),
      .OnePort(1'b0),
      .Seed(64'h27)
  ) u_2p_100x40 (
      .clk_i(clk)
  );

  // Small array forced into a macro
  prim_ram_check #(
      .Depth(64),
      .Width(60),
      .OnePort(1'b0),
      .ForceMacro(1'b1),
      .Seed(64'h28)
  ) u_2p_64x60_macro (
      .clk_i(clk)
  );

  assign done = {
    u_2p_64x60_macro.done,
    u_2p_100x40.done,
    u_2p_64x100.done,
    u_2p_200x70.done,
    u_2p_1024x13.done,
    u_2p_512x32.done,
    u_2p_128x512.done,
    u_2p_128x576.done,
    u_1p_32x64.done,
    u_1p_256x512.done,
    u_1p_300x70.done,
    u_1p_8192x13.done,
    u_1p_128x576.done,
    u_1p_1024x13.done,
    u_1p_512x32.done
  };

  // Sum the checkers once all are done
  initial begin
    int total_passed;
    int total_failed;
    wait (&done);
    total_passed = u_1p_512x32.passed + u_1p_1024x13.passed + u_1p_128x576.passed +
                   u_1p_8192x13.passed + u_1p_300x70.passed + u_1p_256x512.passed +
                   u_1p_32x64.passed + u_2p_128x576.passed + u_2p_128x512.passed +
                   u_2p_512x32.passed + u_2p_1024x13.passed + u_2p_200x70.passed +
                   u_2p_64x100.passed + u_2p_100x40.passed + u_2p_64x60_macro.passed;
    total_failed = u_1p_512x32.failed + u_1p_1024x13.failed + u_1p_128x576.failed +
                   u_1p_8192x13.failed + u_1p_300x70.failed + u_1p_256x512.failed +
                   u_1p_32x64.failed + u_2p_128x576.failed + u_2p_128x512.failed +
                   u_2p_512x32.failed + u_2p_1024x13.failed + u_2p_200x70.failed +
                   u_2p_64x100.failed + u_2p_100x40.failed + u_2p_64x60_macro.failed;
    $display("prim_ram: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "prim_ram failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #10ms;
    $display("prim_ram: 0 passed, 1 failed");
    $fatal(1, "prim_ram timed out");
  end

endmodule
