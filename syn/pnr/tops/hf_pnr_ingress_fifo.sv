// Layout top of the ingress FIFO

module hf_pnr_ingress_fifo
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG,
    // Same width as the host port's ingress record
    localparam int unsigned OpcodeW = $bits(hf_opcode_e),
    localparam int unsigned Width = OpcodeW + HF_TAG_W + HF_GEN_W + HF_HOST_LINE_W + HF_MASK_W + 1
        + HF_DATA_W,
    localparam int unsigned CountW = $clog2(Cfg.IngressDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted requests
    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    output logic             full_o,

    // Request pipeline
    input  logic              pop_i,
    output logic [ Width-1:0] pop_data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  hf_ingress_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(Cfg.IngressDepth)
  ) u_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .full_o     (full_o),
      .pop_i      (pop_i),
      .pop_data_o (pop_data_o),
      .empty_o    (empty_o),
      .count_o    (count_o)
  );

endmodule
