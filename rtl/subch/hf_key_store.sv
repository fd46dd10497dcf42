// Subchannel key store

module hf_key_store
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Copies written by the key manager and the pool map
    input logic        key_wr_valid_i,
    input hf_key_wr_t  key_wr_i,
    input logic        ext_wr_valid_i,
    input hf_ext_key_t ext_wr_i,

    // Extent key ID lookup
    input  logic                     ext_rd_valid_i,
    input  logic [HF_EXT_SLOT_W-1:0] ext_rd_slot_i,
    output logic [  HF_KEY_ID_W-1:0] ext_rd_id_o,

    // Key reads
    input  logic                                         tweak_key_rd_valid_i,
    input  logic [     HF_KEY_ID_W-1:0]                  tweak_key_rd_id_i,
    output logic [        HF_AES_W-1:0]                  tweak_key_rd_o,
    input  logic                                         enc_key_rd_valid_i,
    input  logic [     HF_KEY_ID_W-1:0]                  enc_key_rd_id_i,
    output logic [        HF_AES_W-1:0]                  enc_key_rd_o,
    input  logic [HF_KEY_DEC_PORTS-1:0]                  dec_key_rd_valid_i,
    input  logic [HF_KEY_DEC_PORTS-1:0][HF_KEY_ID_W-1:0] dec_key_rd_id_i,
    output logic [HF_KEY_DEC_PORTS-1:0][   HF_AES_W-1:0] dec_key_rd_o,

    // Keyed commands issued and retired
    input logic                                            issue_valid_i,
    input logic [        HF_KEY_ID_W-1:0]                  issue_id_i,
    input logic [HF_KEY_RETIRE_PORTS-1:0]                  retire_valid_i,
    input logic [HF_KEY_RETIRE_PORTS-1:0][HF_KEY_ID_W-1:0] retire_id_i,

    // Key IDs in flight and end of the sweep
    output logic [Cfg.KeyIds-1:0] busy_o,
    output logic                  ready_o
);

  localparam int unsigned KeyIds = Cfg.KeyIds;
  localparam int unsigned KeyAddrW = (KeyIds > 1) ? $clog2(KeyIds) : 1;
  localparam int unsigned Slots = 1 << HF_EXT_SLOT_W;
  localparam int unsigned SlotWords = Slots / 2;
  localparam int unsigned SlotAddrW = HF_EXT_SLOT_W - 1;
  localparam int unsigned SlotWordW = 2 * HF_KEY_ID_W;
  localparam int unsigned MaxInFlight = Cfg.RdCtx + Cfg.WrCtx;
  localparam int unsigned CountW = $clog2(MaxInFlight + 1);
  localparam int unsigned DeltaW = CountW + 1;

  logic [KeyAddrW-1:0] key_waddr;
  logic sweep_q;
  logic [SlotAddrW-1:0] sweep_addr_q;

  assign key_waddr = key_wr_i.id[KeyAddrW-1:0];

  // K2 copy
  hf_ram_1r1w #(
      .Depth(KeyIds),
      .Width(HF_AES_W)
  ) u_tweak_key (
      .clk_i  (clk_i),
      .we_i   (key_wr_valid_i),
      .waddr_i(key_waddr),
      .wdata_i(key_wr_i.k2),
      .wmask_i('1),
      .re_i   (tweak_key_rd_valid_i),
      .raddr_i(tweak_key_rd_id_i[KeyAddrW-1:0]),
      .rdata_o(tweak_key_rd_o)
  );

  // K1 copy
  hf_ram_1r1w #(
      .Depth(KeyIds),
      .Width(HF_AES_W)
  ) u_enc_key (
      .clk_i  (clk_i),
      .we_i   (key_wr_valid_i),
      .waddr_i(key_waddr),
      .wdata_i(key_wr_i.k1),
      .wmask_i('1),
      .re_i   (enc_key_rd_valid_i),
      .raddr_i(enc_key_rd_id_i[KeyAddrW-1:0]),
      .rdata_o(enc_key_rd_o)
  );

  // Decryption key copy per read port
  for (genvar p = 0; p < HF_KEY_DEC_PORTS; p++) begin : gen_dec_key
    hf_ram_1r1w #(
        .Depth(KeyIds),
        .Width(HF_AES_W)
    ) u_dec_key (
        .clk_i  (clk_i),
        .we_i   (key_wr_valid_i),
        .waddr_i(key_waddr),
        .wdata_i(key_wr_i.dec_key),
        .wmask_i('1),
        .re_i   (dec_key_rd_valid_i[p]),
        .raddr_i(dec_key_rd_id_i[p][KeyAddrW-1:0]),
        .rdata_o(dec_key_rd_o[p])
    );
  end

  // Extent key IDs, two slots a word
  logic slot_we;
  logic [SlotAddrW-1:0] slot_waddr;
  logic [SlotWordW-1:0] slot_wdata;
  logic [SlotWordW-1:0] slot_wmask;
  logic [SlotWordW-1:0] slot_rdata;
  logic slot_half_q;

  always_comb begin
    if (sweep_q) begin
      slot_we    = 1'b1;
      slot_waddr = sweep_addr_q;
      slot_wdata = '0;
      slot_wmask = '1;
    end else begin
      slot_we = ext_wr_valid_i;
      slot_waddr = ext_wr_i.slot[HF_EXT_SLOT_W-1:1];
      slot_wdata = {2{ext_wr_i.id}};
      slot_wmask = ext_wr_i.slot[0] ? {{HF_KEY_ID_W{1'b1}}, {HF_KEY_ID_W{1'b0}}} :
          {{HF_KEY_ID_W{1'b0}}, {HF_KEY_ID_W{1'b1}}};
    end
  end

  hf_ram_1r1w #(
      .Depth(SlotWords),
      .Width(SlotWordW)
  ) u_slot_ids (
      .clk_i  (clk_i),
      .we_i   (slot_we),
      .waddr_i(slot_waddr),
      .wdata_i(slot_wdata),
      .wmask_i(slot_wmask),
      .re_i   (ext_rd_valid_i),
      .raddr_i(ext_rd_slot_i[HF_EXT_SLOT_W-1:1]),
      .rdata_o(slot_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (ext_rd_valid_i) slot_half_q <= ext_rd_slot_i[0];
  end

  assign ext_rd_id_o = slot_half_q ? slot_rdata[SlotWordW-1:HF_KEY_ID_W] :
      slot_rdata[HF_KEY_ID_W-1:0];

  // Sweep the slot table to key ID 0 after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == SlotAddrW'(SlotWords - 1)) sweep_q <= 1'b0;
    end
  end

  assign ready_o = !sweep_q;

  // Count keyed commands in flight per key ID. Key ID 0 is never counted.
  logic [KeyIds-1:0][CountW-1:0] count;

  assign count[0]  = '0;
  assign busy_o[0] = 1'b0;

  for (genvar k = 1; k < KeyIds; k++) begin : gen_count
    logic [CountW-1:0] count_q;
    logic [DeltaW-1:0] up;
    logic [DeltaW-1:0] down;

    always_comb begin
      up   = DeltaW'(issue_valid_i && issue_id_i == HF_KEY_ID_W'(k));
      down = '0;
      for (int unsigned p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin
        down += DeltaW'(retire_valid_i[p] && retire_id_i[p] == HF_KEY_ID_W'(k));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= CountW'(DeltaW'(count_q) + up - down);
      end
    end

    assign count[k]  = count_q;
    assign busy_o[k] = count_q != '0;

`ifndef SYNTHESIS
    a_count_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) DeltaW'(count_q) + up >= down);
    a_count_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        DeltaW'(count_q) + up - down <= DeltaW'(MaxInFlight));
`endif
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin : gen_retire_asserts
    a_retire_id :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i[p] |-> retire_id_i[p] != '0 && 32'(retire_id_i[p]) < KeyIds);
  end
  a_issue_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> issue_id_i != '0 && 32'(issue_id_i) < KeyIds);
  a_key_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_wr_valid_i |-> count[key_waddr] == '0 && !(issue_valid_i && issue_id_i == key_wr_i.id));
  a_key_wr_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_wr_valid_i |-> key_wr_i.id != '0 && 32'(key_wr_i.id) < KeyIds);
  a_tweak_rd_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tweak_key_rd_valid_i |-> tweak_key_rd_id_i != '0 && 32'(tweak_key_rd_id_i) < KeyIds);
  a_enc_rd_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_key_rd_valid_i |-> enc_key_rd_id_i != '0 && 32'(enc_key_rd_id_i) < KeyIds);
  for (genvar p = 0; p < HF_KEY_DEC_PORTS; p++) begin : gen_dec_asserts
    a_dec_rd_id :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_key_rd_valid_i[p] |-> dec_key_rd_id_i[p] != '0 && 32'(dec_key_rd_id_i[p]) < KeyIds);
  end
  a_ext_rd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_rd_valid_i |-> ready_o);
  a_ext_wr_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_wr_valid_i |-> ready_o);
  a_ext_wr_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_wr_valid_i |-> 32'(ext_wr_i.id) < KeyIds);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        key_wr_valid_i,
        ext_wr_valid_i,
        ext_rd_valid_i,
        tweak_key_rd_valid_i,
        enc_key_rd_valid_i,
        dec_key_rd_valid_i,
        issue_valid_i,
        retire_valid_i
      }
  ));
`endif

endmodule
