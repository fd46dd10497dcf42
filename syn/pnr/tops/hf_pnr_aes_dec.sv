// Layout top of the AES decryption pipeline

module hf_pnr_aes_dec
  import hf_aes_pkg::*;
#(
    localparam type meta_t = aes_block_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       in_valid_i,
    input aes_block_t in_block_i,
    input aes_block_t in_key_i,
    input meta_t      in_meta_i,

    output logic       out_valid_o,
    output aes_block_t out_block_o,
    output meta_t      out_meta_o
);

  hf_aes_dec #(
      .meta_t(meta_t)
  ) u_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_block_i (in_block_i),
      .in_key_i   (in_key_i),
      .in_meta_i  (in_meta_i),
      .out_valid_o(out_valid_o),
      .out_block_o(out_block_o),
      .out_meta_o (out_meta_o)
  );

endmodule
