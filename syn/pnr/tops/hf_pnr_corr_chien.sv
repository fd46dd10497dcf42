// Layout top of the Chien search

module hf_pnr_corr_chien
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam int unsigned IdW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Every register holds while advance is low
    input logic advance_i,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  loc_t                        in_lambda_i,
    input  eval_t                       in_omega_i,
    input  logic       [CORR_LEN_W-1:0] in_length_i,
    input  logic                        in_fail_i,
    input  hf_layout_t                  in_layout_i,
    input  logic       [       IdW-1:0] in_id_i,

    // Line whose last chunk is being placed, for the data read one cycle ahead
    output logic [IdW-1:0] next_id_o,

    // Search result, valid for one advancing cycle
    output logic                            res_valid_o,
    output logic       [     HF_DATA_W-1:0] res_error_o,
    output logic       [CORR_POSITIONS-1:0] res_changed_o,
    output logic                            res_fail_o,
    output hf_layout_t                      res_layout_o,
    output logic       [           IdW-1:0] res_id_o
);

  hf_corr_chien #(
      .IdW(IdW)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready_o),
      .in_lambda_i  (in_lambda_i),
      .in_omega_i   (in_omega_i),
      .in_length_i  (in_length_i),
      .in_fail_i    (in_fail_i),
      .in_layout_i  (in_layout_i),
      .in_id_i      (in_id_i),
      .next_id_o    (next_id_o),
      .res_valid_o  (res_valid_o),
      .res_error_o  (res_error_o),
      .res_changed_o(res_changed_o),
      .res_fail_o   (res_fail_o),
      .res_layout_o (res_layout_o),
      .res_id_o     (res_id_o)
  );

endmodule
