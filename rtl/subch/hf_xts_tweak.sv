// XTS tweak engine and read tweak store

module hf_xts_tweak
  import hf_pkg::*;
  import hf_aes_pkg::*;
#(
    parameter hf_cfg_t Cfg    = HF_CFG_DEFAULT,
    parameter type     meta_t = logic
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Subchannel number, constant while out of reset
    input logic [HF_SUBCH_W-1:0] subch_i,

    // Commands at issue
    input logic                      issue_valid_i,
    input logic  [  HF_KEY_ID_W-1:0] issue_key_id_i,
    input logic  [HF_SUB_LINE_W-1:0] issue_line_i,
    input logic                      issue_read_i,
    input logic  [    HF_RCTX_W-1:0] issue_rctx_i,
    input meta_t                     issue_meta_i,

    // Tweak key reads, data the cycle after valid
    output logic                   tweak_key_rd_valid_o,
    output logic [HF_KEY_ID_W-1:0] tweak_key_rd_id_o,
    input  logic [   HF_AES_W-1:0] tweak_key_rd_i,

    // Write tweaks for the encryptor
    output logic                    wr_valid_o,
    output logic  [HF_KEY_ID_W-1:0] wr_key_id_o,
    output logic  [   HF_AES_W-1:0] wr_tweak_o,
    output meta_t                   wr_meta_o,

    // Read tweak store, data the cycle after valid
    input  logic [          1:0]                tweak_rd_valid_i,
    input  logic [          1:0][HF_RCTX_W-1:0] tweak_rd_ctx_i,
    output logic [          1:0][ HF_AES_W-1:0] tweak_rd_o,
    output logic [Cfg.RdCtx-1:0]                tweak_ready_o
);

  localparam int unsigned Latency = AES_LATENCY + 2;
  localparam int unsigned ReadPorts = 2;
  localparam int unsigned CtxAddrW = (Cfg.RdCtx > 1) ? $clog2(Cfg.RdCtx) : 1;

  typedef struct packed {
    logic                   keyed;
    logic [HF_KEY_ID_W-1:0] key_id;
    logic                   read;
    logic [HF_RCTX_W-1:0]   rctx;
    meta_t                  meta;
  } cmd_t;

  logic issue_keyed;

  logic cmd_valid_q;
  cmd_t cmd_q;
  aes_block_t input_q;

  logic aes_valid_q;
  cmd_t aes_cmd_q;
  aes_block_t aes_input_q;
  aes_block_t aes_key_q;

  logic out_valid;
  aes_block_t out_tweak;
  cmd_t out_cmd;

  logic store_we;
  logic [Cfg.RdCtx-1:0] ready_set;
  logic [Cfg.RdCtx-1:0] ready_clear;
  logic [Cfg.RdCtx-1:0] ready_q;

  // Read K2 at issue
  assign issue_keyed = issue_valid_i && issue_key_id_i != '0;
  assign tweak_key_rd_valid_o = issue_keyed;
  assign tweak_key_rd_id_o = issue_key_id_i;

  // Register the command and its tweak input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_valid_q <= 1'b0;
    else cmd_valid_q <= issue_valid_i;
  end

  always_ff @(posedge clk_i) begin
    cmd_q.keyed  <= issue_keyed;
    cmd_q.key_id <= issue_key_id_i;
    cmd_q.read   <= issue_read_i;
    cmd_q.rctx   <= issue_rctx_i;
    cmd_q.meta   <= issue_meta_i;
    input_q      <= {{(HF_AES_W - HF_SUBCH_W - HF_SUB_LINE_W) {1'b0}}, subch_i, issue_line_i};
  end

  // Register the key beside the command
  // Key ID 0 runs under a zero key so that the pipeline never sees unknown bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aes_valid_q <= 1'b0;
    else aes_valid_q <= cmd_valid_q;
  end

  always_ff @(posedge clk_i) begin
    aes_cmd_q   <= cmd_q;
    aes_input_q <= input_q;
    aes_key_q   <= cmd_q.keyed ? tweak_key_rd_i : '0;
  end

  // Encrypt the tweak input under K2
  hf_aes_enc #(
      .meta_t(cmd_t)
  ) u_aes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aes_valid_q),
      .in_block_i (aes_input_q),
      .in_key_i   (aes_key_q),
      .in_meta_i  (aes_cmd_q),
      .out_valid_o(out_valid),
      .out_block_o(out_tweak),
      .out_meta_o (out_cmd)
  );

  // Hand write tweaks to the encryptor
  assign wr_valid_o = out_valid && !out_cmd.read;
  assign wr_key_id_o = out_cmd.key_id;
  assign wr_tweak_o = out_tweak;
  assign wr_meta_o = out_cmd.meta;

  // Store keyed read tweaks, one copy per read port
  assign store_we = out_valid && out_cmd.read && out_cmd.keyed;

  for (genvar p = 0; p < ReadPorts; p++) begin : g_copy
    hf_ram_1r1w #(
        .Depth(Cfg.RdCtx),
        .Width(HF_AES_W)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (store_we),
        .waddr_i(CtxAddrW'(out_cmd.rctx)),
        .wdata_i(out_tweak),
        .wmask_i('1),
        .re_i   (tweak_rd_valid_i[p]),
        .raddr_i(CtxAddrW'(tweak_rd_ctx_i[p])),
        .rdata_o(tweak_rd_o[p])
    );
  end

  // Track the ready bit of every read context
  // A new issue of a context clears its bit, and the store write of its tweak sets it.
  always_comb begin
    ready_set   = '0;
    ready_clear = '0;
    if (store_we) ready_set[out_cmd.rctx] = 1'b1;
    if (issue_valid_i && issue_read_i) ready_clear[issue_rctx_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= '0;
    else ready_q <= (ready_q | ready_set) & ~ready_clear;
  end

  assign tweak_ready_o = ready_q;

`ifndef SYNTHESIS
  // Read contexts with a tweak in the pipeline
  logic [Cfg.RdCtx-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flight_q <= '0;
    else begin
      for (int unsigned c = 0; c < Cfg.RdCtx; c++) begin
        if (out_valid && out_cmd.read && out_cmd.rctx == HF_RCTX_W'(c)) flight_q[c] <= 1'b0;
        if (issue_valid_i && issue_read_i && issue_rctx_i == HF_RCTX_W'(c)) flight_q[c] <= 1'b1;
      end
    end
  end

  // Check the sizes
  initial assert (Cfg.RdCtx <= (1 << HF_RCTX_W));

  // Check the fixed latency
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> ##Latency out_valid);
  a_no_stray_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> $past(
      issue_valid_i, Latency
  ));

  // Check the key reads
  a_key_read_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tweak_key_rd_valid_o |-> tweak_key_rd_id_o != '0);
  a_key_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_q && cmd_q.keyed |-> !$isunknown(
      tweak_key_rd_i
  ));

  // Check known controls and commands
  a_issue_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(issue_valid_i));
  a_issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> !$isunknown(
      {issue_key_id_i, issue_line_i, issue_read_i}
  ));
  a_issue_rctx_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i && issue_read_i |-> !$isunknown(
      issue_rctx_i
  ));
  a_subch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(subch_i));

  // Check the read contexts
  a_rctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i && issue_read_i |->
      {1'b0, issue_rctx_i} < (HF_RCTX_W + 1)'(Cfg.RdCtx));
  a_rctx_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i && issue_read_i |->
      !flight_q[issue_rctx_i]);
  a_ready_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_we |=> ready_q[$past(
      out_cmd.rctx
  )]);

  // Check the store reads
  for (genvar p = 0; p < ReadPorts; p++) begin : g_read_check
    a_read_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tweak_rd_valid_i[p]));
    a_read_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tweak_rd_valid_i[p] |->
        {1'b0, tweak_rd_ctx_i[p]} < (HF_RCTX_W + 1)'(Cfg.RdCtx));
  end
`endif

endmodule
