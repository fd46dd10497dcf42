// Layout top of the evaluator

module hf_pnr_corr_omega
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam int unsigned IdW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  loc_t                        in_lambda_i,
    input  logic       [CORR_LEN_W-1:0] in_length_i,
    input  logic                        in_fail_i,
    input  syn_t                        in_syn_i,
    input  hf_layout_t                  in_layout_i,
    input  logic       [       IdW-1:0] in_id_i,

    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output loc_t                        out_lambda_o,
    output eval_t                       out_omega_o,
    output logic       [CORR_LEN_W-1:0] out_length_o,
    output logic                        out_fail_o,
    output hf_layout_t                  out_layout_o,
    output logic       [       IdW-1:0] out_id_o
);

  hf_corr_omega #(
      .IdW(IdW)
  ) u_unit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready_o),
      .in_lambda_i (in_lambda_i),
      .in_length_i (in_length_i),
      .in_fail_i   (in_fail_i),
      .in_syn_i    (in_syn_i),
      .in_layout_i (in_layout_i),
      .in_id_i     (in_id_i),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_lambda_o(out_lambda_o),
      .out_omega_o (out_omega_o),
      .out_length_o(out_length_o),
      .out_fail_o  (out_fail_o),
      .out_layout_o(out_layout_o),
      .out_id_o    (out_id_o)
  );

endmodule
