// Simulation model of the fakeregfile_128x64 macro

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  // Write the bits selected by the mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one word, the output holds between reads. The macro gives no
  // defined result for bits written on the same edge, so they read back
  // inverted here and a wrapper that relies on them fails in simulation.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
        rdata_out <= mem[raddr_in] ^ wmask_in;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
