// One-read one-write RAM model for proofs

module hf_ram_1r1w #(
    parameter  int unsigned Depth      = 128,
    parameter  int unsigned Width      = 64,
    parameter  bit          ForceMacro = 1'b0,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Store nothing and read a free value, which covers every content. The
  // key-change proof does not depend on what the key store returns.
  logic [Width-1:0] free_word;

  assign rdata_o = free_word;

endmodule
