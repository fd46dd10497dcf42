// XTS line encryptor of the write path

module hf_xts_enc
  import hf_pkg::*;
  import hf_aes_pkg::*;
#(
    parameter type meta_t = logic
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lines from the write buffer and merge
    input logic                    in_valid_i,
    input logic  [  HF_DATA_W-1:0] in_data_i,
    input logic  [HF_KEY_ID_W-1:0] in_key_id_i,
    input logic  [   HF_AES_W-1:0] in_tweak_i,
    input meta_t                   in_meta_i,

    // Data key reads, data the cycle after valid
    output logic                   enc_key_rd_valid_o,
    output logic [HF_KEY_ID_W-1:0] enc_key_rd_id_o,
    input  logic [   HF_AES_W-1:0] enc_key_rd_i,

    // Lines to the encoder
    output logic                  out_valid_o,
    output logic  [HF_DATA_W-1:0] out_data_o,
    output meta_t                 out_meta_o,

    // Keyed lines past their last key use
    output logic                   key_retire_valid_o,
    output logic [HF_KEY_ID_W-1:0] key_retire_id_o
);

  localparam int unsigned Latency = AES_LATENCY + 3;
  localparam logic [HF_AES_W-1:0] AlphaPoly = HF_AES_W'(8'h87);

  typedef struct packed {
    logic                   keyed;
    logic [HF_KEY_ID_W-1:0] key_id;
    meta_t                  meta;
  } info_t;

  // The first lane carries the line's own fields beside its mask
  typedef struct packed {
    info_t      info;
    aes_block_t mask;
  } lead_t;

  // Multiply by alpha in GF(2^128), IEEE 1619 section 5.2
  function automatic aes_block_t mul_alpha(aes_block_t tweak);
    return {tweak[HF_AES_W-2:0], 1'b0} ^ (tweak[HF_AES_W-1] ? AlphaPoly : '0);
  endfunction

  logic in_keyed;

  logic line_valid_q;
  info_t line_info_q;
  logic [HF_DATA_W-1:0] line_data_q;
  aes_block_t line_tweak_q;

  aes_block_t [HF_XTS_BLOCKS-1:0] tweak;

  logic aes_valid_q;
  info_t aes_info_q;
  aes_block_t aes_key_q;
  aes_block_t [HF_XTS_BLOCKS-1:0] aes_block_q;
  aes_block_t [HF_XTS_BLOCKS-1:0] aes_mask_q;

  logic [HF_XTS_BLOCKS-1:0] lane_valid;
  aes_block_t [HF_XTS_BLOCKS-1:0] lane_block;
  aes_block_t [HF_XTS_BLOCKS-1:0] lane_mask;
  info_t lane_info;

  logic out_valid_q;
  logic [HF_DATA_W-1:0] out_data_q;
  meta_t out_meta_q;
  logic retire_valid_q;
  logic [HF_KEY_ID_W-1:0] retire_id_q;

  // Read K1 as the line enters
  assign in_keyed = in_valid_i && in_key_id_i != '0;
  assign enc_key_rd_valid_o = in_keyed;
  assign enc_key_rd_id_o = in_key_id_i;

  // Register the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) line_valid_q <= 1'b0;
    else line_valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    line_info_q  <= '{keyed: in_keyed, key_id: in_key_id_i, meta: in_meta_i};
    line_data_q  <= in_data_i;
    line_tweak_q <= in_tweak_i;
  end

  // Derive the block tweaks
  assign tweak[0] = line_tweak_q;

  for (genvar j = 1; j < HF_XTS_BLOCKS; j++) begin : g_tweak
    assign tweak[j] = mul_alpha(tweak[j-1]);
  end

  // Whiten the blocks and register them with the key
  // A plaintext line travels in the masks, and its AES lanes run on a zero key and are ignored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aes_valid_q <= 1'b0;
    else aes_valid_q <= line_valid_q;
  end

  always_ff @(posedge clk_i) begin
    aes_info_q <= line_info_q;
    aes_key_q  <= line_info_q.keyed ? enc_key_rd_i : '0;
    for (int unsigned j = 0; j < HF_XTS_BLOCKS; j++) begin
      aes_block_q[j] <= line_info_q.keyed ? line_data_q[HF_AES_W*j+:HF_AES_W] ^ tweak[j] : '0;
      aes_mask_q[j]  <= line_info_q.keyed ? tweak[j] : line_data_q[HF_AES_W*j+:HF_AES_W];
    end
  end

  // Encrypt the four blocks
  for (genvar j = 0; j < HF_XTS_BLOCKS; j++) begin : g_lane
    if (j == 0) begin : g_lead
      lead_t lead_out;

      hf_aes_enc #(
          .meta_t(lead_t)
      ) u_aes (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (aes_valid_q),
          .in_block_i (aes_block_q[j]),
          .in_key_i   (aes_key_q),
          .in_meta_i  ('{info: aes_info_q, mask: aes_mask_q[j]}),
          .out_valid_o(lane_valid[j]),
          .out_block_o(lane_block[j]),
          .out_meta_o (lead_out)
      );

      assign lane_info = lead_out.info;
      assign lane_mask[j] = lead_out.mask;
    end else begin : g_follow
      hf_aes_enc #(
          .meta_t(aes_block_t)
      ) u_aes (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (aes_valid_q),
          .in_block_i (aes_block_q[j]),
          .in_key_i   (aes_key_q),
          .in_meta_i  (aes_mask_q[j]),
          .out_valid_o(lane_valid[j]),
          .out_block_o(lane_block[j]),
          .out_meta_o (lane_mask[j])
      );
    end
  end

  // Unwhiten and register the line for the encoder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      out_valid_q    <= lane_valid[0];
      retire_valid_q <= lane_valid[0] && lane_info.keyed;
    end
  end

  always_ff @(posedge clk_i) begin
    out_meta_q  <= lane_info.meta;
    retire_id_q <= lane_info.key_id;
    for (int unsigned j = 0; j < HF_XTS_BLOCKS; j++) begin
      out_data_q[HF_AES_W*j+:HF_AES_W] <= lane_info.keyed ? lane_block[j] ^ lane_mask[j] :
          lane_mask[j];
    end
  end

  assign out_valid_o        = out_valid_q;
  assign out_data_o         = out_data_q;
  assign out_meta_o         = out_meta_q;
  assign key_retire_valid_o = retire_valid_q;
  assign key_retire_id_o    = retire_id_q;

`ifndef SYNTHESIS
  // Check the fixed latency and the lanes in step
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  a_no_stray_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));
  a_lanes_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == {HF_XTS_BLOCKS{lane_valid[0]}});

  // Check the key reads and retirements
  a_key_read_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_key_rd_valid_o |-> enc_key_rd_id_o != '0);
  a_key_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_valid_q && line_info_q.keyed |->
      !$isunknown(
      enc_key_rd_i
  ));
  a_retire_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_retire_valid_o |-> out_valid_o && key_retire_id_o != '0);

  // Check known controls and lines
  a_in_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_data_i, in_key_id_i}
  ));
  a_in_tweak_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_key_id_i != '0 |->
      !$isunknown(
      in_tweak_i
  ));
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_data_o));
`endif

endmodule
