// AES-128 decryption pipeline

module hf_aes_dec
  import hf_aes_pkg::*;
#(
    parameter type meta_t = logic
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic       in_valid_i,
    input aes_block_t in_block_i,
    input aes_block_t in_key_i,
    input meta_t      in_meta_i,

    output logic       out_valid_o,
    output aes_block_t out_block_o,
    output meta_t      out_meta_o
);

  logic           [AES_STAGES:0] valid;
  aes_state_t     [AES_STAGES:0] state;
  aes_key_state_t [AES_STAGES:0] key;
  meta_t                         meta  [AES_STAGES+1];

  assign valid[0] = in_valid_i;
  assign state[0] = '{block: in_block_i, cut: '0};
  assign key[0]   = '{key: in_key_i, cut: '0};
  assign meta[0]  = in_meta_i;

  // Chain the stages
  for (genvar s = 0; s < AES_STAGES; s++) begin : g_stage
    localparam int unsigned FirstPiece =
        (s == 0) ? 0 : AES_FIRST_STAGE_PIECES + AES_STAGE_PIECES * (s - 1);

    hf_aes_dec_stage #(
        .meta_t    (meta_t),
        .FirstPiece(FirstPiece),
        .Pieces    ((s == 0) ? AES_FIRST_STAGE_PIECES : AES_STAGE_PIECES)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (valid[s]),
        .in_state_i (state[s]),
        .in_key_i   (key[s]),
        .in_meta_i  (meta[s]),
        .out_valid_o(valid[s+1]),
        .out_state_o(state[s+1]),
        .out_key_o  (key[s+1]),
        .out_meta_o (meta[s+1])
    );
  end

  assign out_valid_o = valid[AES_STAGES];
  assign out_block_o = state[AES_STAGES].block;
  assign out_meta_o  = meta[AES_STAGES];

  // The last stage passes no key and no cut, and synthesis removes their registers
  aes_key_state_t unused_key;
  aes_block_cut_t unused_cut;
  assign unused_key = key[AES_STAGES];
  assign unused_cut = state[AES_STAGES].cut;

`ifndef SYNTHESIS
  // Check that the last stage ends with round 10
  initial assert ((AES_PIECES - AES_FIRST_STAGE_PIECES) % AES_STAGE_PIECES == 0);

  // Check the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##AES_LATENCY out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, AES_LATENCY
  ));

  // Check for known controls and data
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_block_i, in_key_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_block_o));
`endif

endmodule
