// Layout top of the address decoder

module hf_pnr_addr_decode
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_window_t [HF_WINDOWS-1:0] window_i,

    input  logic     in_valid_i,
    input  hf_pipe_t in_i,
    output logic     in_ready_o,

    output logic     out_valid_o,
    output hf_pipe_t out_o,
    input  logic     out_ready_i
);

  hf_addr_decode #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .window_i   (window_i),
      .in_valid_i (in_valid_i),
      .in_i       (in_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_o      (out_o),
      .out_ready_i(out_ready_i)
  );

endmodule
