// XTS-AES-128 read decryption

module hf_xts_dec
  import hf_pkg::*;
  import hf_aes_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter type meta_t = logic,
    // Cycles from a line's entry to its check verdict on discard_i
    parameter int unsigned DiscardStage = 2
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Keyed lines from R capture
    input logic                    in_valid_i,
    input logic  [  HF_DATA_W-1:0] in_data_i,
    input logic  [HF_KEY_ID_W-1:0] in_key_id_i,
    input logic  [  HF_RCTX_W-1:0] in_arid_i,
    input meta_t                   in_meta_i,

    // Nonzero remainder of the line that entered DiscardStage cycles ago
    input logic discard_i,

    // Decrypted or discarded lines
    output logic                  out_valid_o,
    output logic                  out_discard_o,
    output logic  [HF_DATA_W-1:0] out_data_o,
    output meta_t                 out_meta_o,

    // Keyed lines from the corrector
    input  logic                    corr_in_valid_i,
    output logic                    corr_in_ready_o,
    input  logic  [  HF_DATA_W-1:0] corr_in_data_i,
    input  logic  [HF_KEY_ID_W-1:0] corr_in_key_id_i,
    input  logic  [  HF_RCTX_W-1:0] corr_in_arid_i,
    input  meta_t                   corr_in_meta_i,

    // Decrypted corrected lines
    output logic                  corr_out_valid_o,
    output logic  [HF_DATA_W-1:0] corr_out_data_o,
    output meta_t                 corr_out_meta_o,

    // Tweak store reads, data the cycle after valid
    output logic [          1:0]                tweak_rd_valid_o,
    output logic [          1:0][HF_RCTX_W-1:0] tweak_rd_ctx_o,
    input  logic [          1:0][ HF_AES_W-1:0] tweak_rd_i,
    input  logic [Cfg.RdCtx-1:0]                tweak_ready_i,

    // Decryption key reads, data the cycle after valid
    output logic [HF_KEY_DEC_PORTS-1:0]                  dec_key_rd_valid_o,
    output logic [HF_KEY_DEC_PORTS-1:0][HF_KEY_ID_W-1:0] dec_key_rd_id_o,
    input  logic [HF_KEY_DEC_PORTS-1:0][   HF_AES_W-1:0] dec_key_rd_i,

    // Keyed reads past their last key use
    output logic [1:0]                  key_retire_valid_o,
    output logic [1:0][HF_KEY_ID_W-1:0] key_retire_id_o
);

  localparam int unsigned Blocks = HF_XTS_BLOCKS;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned LastBlock = Blocks - 1;

  // Store read, whitening register, then the AES stages
  localparam int unsigned Latency = AES_LATENCY + 2;
  localparam int unsigned CorrLatency = AES_LATENCY + 1 + Blocks;

  localparam int unsigned TweakMain = 0;
  localparam int unsigned TweakCorr = 1;
  localparam int unsigned RetireRead = 0;
  localparam int unsigned RetireCorr = 1;

  typedef aes_block_t [Blocks-1:0] line_blocks_t;

  // Block of the corrector path with its line
  typedef struct packed {
    aes_block_t             tweak;
    logic [BlockW-1:0]      index;
    logic [HF_KEY_ID_W-1:0] key_id;
    meta_t                  meta;
  } corr_tag_t;

  // Multiply by alpha in GF(2^128), the tweak being a little-endian value
  function automatic aes_block_t mul_alpha(aes_block_t tweak);
    return {tweak[AES_BLOCK_W-2:0], 1'b0} ^ (tweak[AES_BLOCK_W-1] ? 128'h87 : 128'h0);
  endfunction

  // Main path line control by age
  logic         [      Latency:0]                  line_valid;
  logic         [      Latency:0]                  line_discard;
  logic         [      Latency:0][HF_KEY_ID_W-1:0] line_key_id;
  meta_t                                           line_meta          [Latency+1];

  // Main path data
  line_blocks_t                                    cipher_q;
  line_blocks_t                                    tweak;
  line_blocks_t                                    white_q;
  line_blocks_t                                    white_tweak_q;
  aes_block_t                                      white_key_q;
  logic         [     Blocks-1:0]                  aes_out_valid;
  line_blocks_t                                    aes_out_block;
  line_blocks_t                                    aes_out_tweak;

  // Corrector path
  logic                                            corr_accept;
  logic                                            corr_busy_q;
  logic         [     BlockW-1:0]                  corr_block_q;
  line_blocks_t                                    corr_data_q;
  logic         [HF_KEY_ID_W-1:0]                  corr_key_id_q;
  meta_t                                           corr_meta_q;
  aes_block_t                                      corr_tweak;
  aes_block_t                                      corr_tweak_q;
  aes_block_t                                      corr_key;
  aes_block_t                                      corr_key_q;
  logic                                            corr_aes_valid_q;
  aes_block_t                                      corr_aes_block_q;
  aes_block_t                                      corr_aes_key_q;
  corr_tag_t                                       corr_aes_tag_q;
  logic                                            corr_aes_out_valid;
  aes_block_t                                      corr_aes_out_block;
  corr_tag_t                                       corr_aes_out_tag;
  aes_block_t                                      corr_plain;
  aes_block_t   [  LastBlock-1:0]                  corr_collect_q;

  // Main path

  // Read the tweak and the key at entry
  assign tweak_rd_valid_o[TweakMain] = in_valid_i;
  assign tweak_rd_ctx_o[TweakMain] = in_arid_i;
  assign dec_key_rd_valid_o[HF_KEY_DEC_READ] = in_valid_i;
  assign dec_key_rd_id_o[HF_KEY_DEC_READ] = in_key_id_i;

  assign line_valid[0] = in_valid_i;
  assign line_discard[0] = 1'b0;
  assign line_key_id[0] = in_key_id_i;
  assign line_meta[0] = in_meta_i;

  // Carry the line control, taking the verdict at its stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid[Latency:1]   <= '0;
      line_discard[Latency:1] <= '0;
    end else begin
      for (int unsigned a = 0; a < Latency; a++) begin
        line_valid[a+1] <= line_valid[a];
        if (a == DiscardStage) line_discard[a+1] <= line_valid[a] && discard_i;
        else line_discard[a+1] <= line_discard[a];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < Latency; a++) begin
      line_key_id[a+1] <= line_key_id[a];
      line_meta[a+1]   <= line_meta[a];
    end
  end

  // Capture the ciphertext
  always_ff @(posedge clk_i) begin
    if (in_valid_i) cipher_q <= in_data_i;
  end

  // Form T1 to T3 from T0
  assign tweak[0] = tweak_rd_i[TweakMain];
  for (genvar j = 1; j < Blocks; j++) begin : g_tweak
    assign tweak[j] = mul_alpha(tweak[j-1]);
  end

  // Whiten ahead of the AES stages, because their first stage has no time for it
  always_ff @(posedge clk_i) begin
    if (line_valid[1]) begin
      white_q       <= cipher_q ^ tweak;
      white_tweak_q <= tweak;
      white_key_q   <= dec_key_rd_i[HF_KEY_DEC_READ];
    end
  end

  // Decrypt the four blocks
  for (genvar j = 0; j < Blocks; j++) begin : g_block
    hf_aes_dec #(
        .meta_t(aes_block_t)
    ) u_aes (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (line_valid[2]),
        .in_block_i (white_q[j]),
        .in_key_i   (white_key_q),
        .in_meta_i  (white_tweak_q[j]),
        .out_valid_o(aes_out_valid[j]),
        .out_block_o(aes_out_block[j]),
        .out_meta_o (aes_out_tweak[j])
    );
  end

  assign out_valid_o   = line_valid[Latency] && !line_discard[Latency];
  assign out_discard_o = line_valid[Latency] && line_discard[Latency];
  assign out_data_o    = aes_out_block ^ aes_out_tweak;
  assign out_meta_o    = line_meta[Latency];

  // Retire a clean line on the key store's READ port. A discarded line comes back through the
  // corrector and retires there. Lines delivered poisoned or dropped by a port reset never
  // leave this unit, so whoever drops them retires them.
  assign key_retire_valid_o[RetireRead] = out_valid_o;
  assign key_retire_id_o[RetireRead] = line_key_id[Latency];

  // Corrector path

  // Take a line while the last block of the previous one is sent
  assign corr_in_ready_o = !corr_busy_q || corr_block_q == BlockW'(LastBlock);
  assign corr_accept = corr_in_valid_i && corr_in_ready_o;

  assign tweak_rd_valid_o[TweakCorr] = corr_accept;
  assign tweak_rd_ctx_o[TweakCorr] = corr_in_arid_i;
  assign dec_key_rd_valid_o[HF_KEY_DEC_CORR] = corr_accept;
  assign dec_key_rd_id_o[HF_KEY_DEC_CORR] = corr_in_key_id_i;

  // Count the blocks sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_busy_q  <= 1'b0;
      corr_block_q <= '0;
    end else if (corr_accept) begin
      corr_busy_q  <= 1'b1;
      corr_block_q <= '0;
    end else if (corr_busy_q) begin
      corr_busy_q  <= corr_block_q != BlockW'(LastBlock);
      corr_block_q <= corr_block_q + BlockW'(1);
    end
  end

  // Hold the line while its blocks are sent
  always_ff @(posedge clk_i) begin
    if (corr_accept) begin
      corr_data_q   <= corr_in_data_i;
      corr_key_id_q <= corr_in_key_id_i;
      corr_meta_q   <= corr_in_meta_i;
    end
  end

  // Use the store data for the first block, then the held key and the doubled tweak
  assign corr_tweak = corr_block_q == '0 ? tweak_rd_i[TweakCorr] : corr_tweak_q;
  assign corr_key   = corr_block_q == '0 ? dec_key_rd_i[HF_KEY_DEC_CORR] : corr_key_q;

  always_ff @(posedge clk_i) begin
    if (corr_busy_q) begin
      corr_tweak_q <= mul_alpha(corr_tweak);
      corr_key_q   <= corr_key;
    end
  end

  // Whiten one block a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) corr_aes_valid_q <= 1'b0;
    else corr_aes_valid_q <= corr_busy_q;
  end

  always_ff @(posedge clk_i) begin
    if (corr_busy_q) begin
      corr_aes_block_q <= corr_data_q[corr_block_q] ^ corr_tweak;
      corr_aes_key_q <= corr_key;
      corr_aes_tag_q <= '{
          tweak: corr_tweak,
          index: corr_block_q,
          key_id: corr_key_id_q,
          meta: corr_meta_q
      };
    end
  end

  hf_aes_dec #(
      .meta_t(corr_tag_t)
  ) u_corr_aes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (corr_aes_valid_q),
      .in_block_i (corr_aes_block_q),
      .in_key_i   (corr_aes_key_q),
      .in_meta_i  (corr_aes_tag_q),
      .out_valid_o(corr_aes_out_valid),
      .out_block_o(corr_aes_out_block),
      .out_meta_o (corr_aes_out_tag)
  );

  assign corr_plain = corr_aes_out_block ^ corr_aes_out_tag.tweak;

  // Collect the line, its last block going straight out
  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < LastBlock; j++) begin
      if (corr_aes_out_valid && corr_aes_out_tag.index == BlockW'(j))
        corr_collect_q[j] <= corr_plain;
    end
  end

  assign corr_out_valid_o = corr_aes_out_valid && corr_aes_out_tag.index == BlockW'(LastBlock);
  assign corr_out_data_o = {corr_plain, corr_collect_q};
  assign corr_out_meta_o = corr_aes_out_tag.meta;

  // Retire every corrected line on the key store's CORR port
  assign key_retire_valid_o[RetireCorr] = corr_out_valid_o;
  assign key_retire_id_o[RetireCorr] = corr_aes_out_tag.key_id;

`ifndef SYNTHESIS
  // Check the parameters
  initial assert (DiscardStage < Latency);
  initial assert (Blocks == 4 && HF_KEY_DEC_PORTS == 2);

  // Check for known controls
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, discard_i, corr_in_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_key_id_i, in_arid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_in_valid_i |-> !$isunknown(
      {corr_in_key_id_i, corr_in_arid_i}
  ));

  // Take only keyed lines whose tweak is in the store
  a_main_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> in_key_id_i != '0 && 32'(in_key_id_i) < Cfg.KeyIds);
  a_corr_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_in_valid_i |-> corr_in_key_id_i != '0 && 32'(corr_in_key_id_i) < Cfg.KeyIds);
  a_main_tweak_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> tweak_ready_i[in_arid_i]);
  a_corr_tweak_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_accept |-> tweak_ready_i[corr_in_arid_i]);

  // Discard only a line that is there
  a_discard_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_i |-> line_valid[DiscardStage]);

  // Check the corrector handshake
  a_corr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_in_valid_i && !corr_in_ready_o |=> corr_in_valid_i && $stable(
      {corr_in_data_i, corr_in_key_id_i, corr_in_arid_i, corr_in_meta_i}
  ));
  a_corr_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_accept |=> !corr_accept ##1 !corr_accept ##1 !corr_accept);

  // Check the fixed latencies and the AES pipelines beside the control
  a_main_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> ##Latency out_valid_o || out_discard_o);
  a_main_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o || out_discard_o |-> $past(
      in_valid_i, Latency
  ));
  a_main_one_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_valid_o && out_discard_o));
  a_main_aes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_out_valid == {Blocks{line_valid[Latency]}});
  a_corr_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_accept |-> ##CorrLatency corr_out_valid_o);
  a_corr_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_out_valid_o |-> $past(
      corr_accept, CorrLatency
  ));

  // Retire keyed lines only
  a_retire_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   key_retire_valid_o[RetireRead] |-> key_retire_id_o[RetireRead] != '0);
  a_retire_corr_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   key_retire_valid_o[RetireCorr] |-> key_retire_id_o[RetireCorr] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o || out_discard_o |-> !$isunknown(
      line_key_id[Latency]
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_out_valid_o |-> !$isunknown(
      corr_out_data_o
  ));
`endif

endmodule
