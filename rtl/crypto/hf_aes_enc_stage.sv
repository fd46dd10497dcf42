// AES-128 encryption stage

module hf_aes_enc_stage
  import hf_aes_pkg::*;
#(
    parameter type meta_t = logic,
    // Pieces FirstPiece to FirstPiece + Pieces - 1, piece 2r - 2 being the head and piece 2r - 1
    // the tail of round r of FIPS 197 section 5.1
    parameter int unsigned FirstPiece = AES_FIRST_STAGE_PIECES,
    parameter int unsigned Pieces = AES_STAGE_PIECES
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic           in_valid_i,
    input aes_state_t     in_state_i,
    input aes_key_state_t in_key_i,
    input meta_t          in_meta_i,

    output logic           out_valid_o,
    output aes_state_t     out_state_o,
    output aes_key_state_t out_key_o,
    output meta_t          out_meta_o
);

  aes_state_t     [Pieces:0] state;
  aes_key_state_t [Pieces:0] key;

  aes_state_t                state_q;
  aes_key_state_t            key_q;
  meta_t                     meta_q;
  logic                      valid_q;

  // Add round key 0 and start key step 1 in the first stage
  if (FirstPiece == 0) begin : g_first
    assign state[0] = '{block: in_state_i.block ^ in_key_i.key, cut: '0};
    assign key[0]   = '{key: in_key_i.key, cut: key_core_head(key_core_input(in_key_i.key))};
  end else begin : g_next
    assign state[0] = in_state_i;
    assign key[0]   = in_key_i;
  end

  // Run each head beside the end of its key step and each tail beside the start of the next
  for (genvar i = 0; i < Pieces; i++) begin : g_piece
    localparam int unsigned Piece = FirstPiece + i;
    localparam int unsigned Round = Piece / 2 + 1;

    if (Piece % 2 == 0) begin : g_head
      assign state[i+1] = enc_round_head(state[i].block);
      assign key[i+1] = '{
              key:
              key_step
              (
                  key[i].key, key_core_tail(key_core_input(key[i].key), key[i].cut, AES_RCON[Round])
              ),
              cut: '0
          };
    end else if (Round < AES_ROUNDS) begin : g_tail
      assign state[i+1] = '{block: enc_round_tail(state[i], key[i].key, 1'b0), cut: '0};
      assign key[i+1]   = '{key: key[i].key, cut: key_core_head(key_core_input(key[i].key))};
    end else begin : g_final
      assign state[i+1] = '{block: enc_round_tail(state[i], key[i].key, 1'b1), cut: '0};
      assign key[i+1]   = '0;
    end
  end

  // Register the stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    state_q <= state[Pieces];
    key_q   <= key[Pieces];
    meta_q  <= in_meta_i;
  end

  assign out_valid_o = valid_q;
  assign out_state_o = state_q;
  assign out_key_o   = key_q;
  assign out_meta_o  = meta_q;

`ifndef SYNTHESIS
  // Check the piece numbers
  initial assert (Pieces > 0 && FirstPiece + Pieces <= AES_PIECES);

  // Check the latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |=> out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(in_valid_i));

  // Check for known inputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_state_i, in_key_i}
  ));
`endif

endmodule
