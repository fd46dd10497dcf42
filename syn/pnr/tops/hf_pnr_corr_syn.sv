// Layout top of the syndrome stage

module hf_pnr_corr_syn
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam int unsigned Depth = 2,
    localparam int unsigned IdW   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic       [HF_CHECK_W-1:0] in_remainder_i,
    input  hf_layout_t                  in_layout_i,
    input  logic       [       IdW-1:0] in_id_i,

    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output syn_t                 out_syn_o,
    output hf_layout_t           out_layout_o,
    output logic       [IdW-1:0] out_id_o
);

  hf_corr_syn #(
      .Depth(Depth),
      .IdW  (IdW)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready_o),
      .in_remainder_i(in_remainder_i),
      .in_layout_i   (in_layout_i),
      .in_id_i       (in_id_i),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_syn_o     (out_syn_o),
      .out_layout_o  (out_layout_o),
      .out_id_o      (out_id_o)
  );

endmodule
