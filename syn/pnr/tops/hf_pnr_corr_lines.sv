// Layout top of the corrector's line store

module hf_pnr_corr_lines
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam int unsigned Lines = 16,
    localparam int unsigned LineW = $bits(chk_meta_t) + HF_DATA_W,
    localparam int unsigned IdW   = $clog2(Lines)
) (
    input logic clk_i,

    // Line taken by the corrector
    input logic             we_i,
    input logic [  IdW-1:0] waddr_i,
    input logic [LineW-1:0] wdata_i,

    // Line read for its result
    input  logic             re_i,
    input  logic [  IdW-1:0] raddr_i,
    output logic [LineW-1:0] rdata_o
);

  // Tie the mask as the corrector does
  hf_ram_1r1w #(
      .Depth(Lines),
      .Width(LineW)
  ) u_unit (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .wmask_i('1),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

endmodule
