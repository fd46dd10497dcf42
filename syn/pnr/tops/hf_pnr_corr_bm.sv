// Layout top of one Berlekamp-Massey unit

module hf_pnr_corr_bm
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam int unsigned IdW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Line to solve
    input  logic                 load_i,
    output logic                 idle_o,
    input  syn_t                 load_syn_i,
    input  hf_layout_t           load_layout_i,
    input  logic       [IdW-1:0] load_id_i,

    // Locator, held until taken
    output logic                        done_o,
    input  logic                        take_i,
    output loc_t                        out_lambda_o,
    output logic       [CORR_LEN_W-1:0] out_length_o,
    output logic                        out_fail_o,
    output syn_t                        out_syn_o,
    output hf_layout_t                  out_layout_o,
    output logic       [       IdW-1:0] out_id_o
);

  hf_corr_bm #(
      .IdW(IdW)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load_i),
      .idle_o       (idle_o),
      .load_syn_i   (load_syn_i),
      .load_layout_i(load_layout_i),
      .load_id_i    (load_id_i),
      .done_o       (done_o),
      .take_i       (take_i),
      .out_lambda_o (out_lambda_o),
      .out_length_o (out_length_o),
      .out_fail_o   (out_fail_o),
      .out_syn_o    (out_syn_o),
      .out_layout_o (out_layout_o),
      .out_id_o     (out_id_o)
  );

endmodule
