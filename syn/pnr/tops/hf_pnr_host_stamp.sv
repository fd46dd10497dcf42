// Layout top of the host port's tag stamps

module hf_pnr_host_stamp
  import hf_pkg::*;
  import hf_pnr_pkg::*;
(
    input logic clk_i,

    // Stamp of an accepted tag
    input logic                    we_i,
    input logic [    HF_TAG_W-1:0] waddr_i,
    input logic [HF_TIMEOUT_W-1:0] wdata_i,

    // Timeout sweep
    input  logic [    HF_TAG_W-1:0] raddr_i,
    output logic [HF_TIMEOUT_W-1:0] rdata_o
);

  // Tie the mask and read enable as the host port does
  hf_ram_1r1w #(
      .Depth(HF_TAGS),
      .Width(HF_TIMEOUT_W)
  ) u_unit (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .wmask_i('1),
      .re_i   (1'b1),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

endmodule
