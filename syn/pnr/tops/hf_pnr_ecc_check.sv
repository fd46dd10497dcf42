// Layout top of the fast check

module hf_pnr_ecc_check
  import hf_pkg::*;
  import hf_ecc_tables_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam type meta_t = hf_rdbuf_pkg::chk_meta_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        in_valid_i,
    input logic       [ HF_DATA_W-1:0] in_data_i,
    input logic       [HF_CHECK_W-1:0] in_user_i,
    input logic       [           1:0] in_resp_i,
    input hf_layout_t                  in_layout_i,
    input meta_t                       in_meta_i,

    output logic                     out_valid_o,
    output logic    [ HF_DATA_W-1:0] out_data_o,
    output logic    [HF_CHECK_W-1:0] out_check_o,
    output logic    [HF_CHECK_W-1:0] out_remainder_o,
    output hf_chk_e                  out_chk_o,
    output meta_t                    out_meta_o
);

  hf_ecc_check #(
      .meta_t(meta_t)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_data_i      (in_data_i),
      .in_user_i      (in_user_i),
      .in_resp_i      (in_resp_i),
      .in_layout_i    (in_layout_i),
      .in_meta_i      (in_meta_i),
      .out_valid_o    (out_valid_o),
      .out_data_o     (out_data_o),
      .out_check_o    (out_check_o),
      .out_remainder_o(out_remainder_o),
      .out_chk_o      (out_chk_o),
      .out_meta_o     (out_meta_o)
  );

endmodule
