// Extent pool map

module hf_pool_map
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Static partition loaded
    output logic ready_o,

    // Permission copy updates, one word index for every host
    output logic                                          perm_wr_valid_o,
    output logic [HF_PERM_ADDR_W-1:0]                     perm_wr_addr_o,
    output logic [HF_PERM_WORD_W-1:0]                     perm_wr_mask_o,
    output logic [  Cfg.NumHosts-1:0][HF_PERM_WORD_W-1:0] perm_wr_data_o,
    output logic                                          revoke_valid_o,
    output logic [      HF_EXT_W-1:0]                     revoke_ext_o,

    // Release snapshot
    output logic                    snap_start_o,
    output logic [Cfg.NumHosts-1:0] snap_hosts_o,
    input  logic                    snap_empty_i
);

  localparam int unsigned SlotW = $clog2(HF_PERM_PER_WORD);
  localparam int unsigned Words = 1 << HF_PERM_ADDR_W;

  typedef enum logic [1:0] {
    EXT_FREE      = 2'd0,
    EXT_OWNED     = 2'd1,
    EXT_SHARED    = 2'd2,
    EXT_RELEASING = 2'd3
  } ext_state_e;

  typedef struct packed {
    ext_state_e              state;
    logic [HF_HOST_W-1:0]    owner;
    logic [Cfg.NumHosts-1:0] share;
  } ext_entry_t;

  localparam int unsigned EntryW = $bits(ext_entry_t);

  typedef enum logic {
    MAP_LOAD,
    MAP_READY
  } map_state_e;

  map_state_e state_q;
  map_state_e state_d;
  logic [HF_PERM_ADDR_W-1:0] word_q;
  logic [HF_PERM_ADDR_W-1:0] word_d;

  logic [HF_SUBCH_W-1:0] word_subch;
  logic [HF_EXT_SLOT_W-1:0] word_slot;
  logic [HF_HOST_W:0] word_owner;
  logic word_owned;
  ext_entry_t word_entry;
  logic [HF_PERM_PER_WORD*EntryW-1:0] table_wdata;

  // The extent manager is not built, so the table is written once and
  // nothing reads it back yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HF_PERM_PER_WORD*EntryW-1:0] table_rdata;
  logic snap_empty_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign snap_empty_unused = snap_empty_i;

  // Step through every permission word once after reset
  always_comb begin
    state_d = state_q;
    word_d  = word_q;
    if (state_q == MAP_LOAD) begin
      word_d = word_q + 1'b1;
      if (word_q == HF_PERM_ADDR_W'(Words - 1)) begin
        state_d = MAP_READY;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MAP_LOAD;
      word_q  <= '0;
    end else begin
      state_q <= state_d;
      word_q  <= word_d;
    end
  end

  assign ready_o = state_q == MAP_READY;

  // Find the static owner, shared by all sixteen extents of a word
  assign word_subch = word_q[HF_PERM_ADDR_W-1:HF_PERM_ADDR_W-HF_SUBCH_W];
  assign word_slot = {word_q[HF_PERM_ADDR_W-HF_SUBCH_W-1:0], SlotW'(0)};
  assign word_owner = hf_default_owner(Cfg, word_slot);
  assign word_owned = word_owner[HF_HOST_W] && 32'(word_subch) < Cfg.NumSubch;

  // Write the owner's copy with read-write and every other copy with none
  assign perm_wr_valid_o = state_q == MAP_LOAD;
  assign perm_wr_addr_o = word_q;
  assign perm_wr_mask_o = '1;

  for (genvar h = 0; h < Cfg.NumHosts; h++) begin : gen_host
    assign perm_wr_data_o[h] = (word_owned && word_owner[HF_HOST_W-1:0] == HF_HOST_W'(h)) ?
                               {HF_PERM_PER_WORD{HF_PERM_RW}} : {HF_PERM_PER_WORD{HF_PERM_NONE}};
  end

  // Load the authoritative table with the same partition
  always_comb begin
    word_entry       = '0;
    word_entry.state = word_owned ? EXT_OWNED : EXT_FREE;
    word_entry.owner = word_owned ? word_owner[HF_HOST_W-1:0] : '0;
  end

  assign table_wdata = {HF_PERM_PER_WORD{word_entry}};

  hf_ram_1p #(
      .Depth(Words),
      .Width(HF_PERM_PER_WORD * EntryW)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (perm_wr_valid_o),
      .we_i   (1'b1),
      .addr_i (word_q),
      .wdata_i(table_wdata),
      .rdata_o(table_rdata)
  );

  // Releases and the snapshot belong to the extent manager
  assign revoke_valid_o = 1'b0;
  assign revoke_ext_o   = '0;
  assign snap_start_o   = 1'b0;
  assign snap_hosts_o   = '0;

`ifndef SYNTHESIS
  a_ready_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> ready_o);
  a_no_write_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> !perm_wr_valid_o);
  logic [Cfg.NumHosts-1:0] host_granted;
  for (genvar h = 0; h < Cfg.NumHosts; h++) begin : gen_granted
    assign host_granted[h] = perm_wr_data_o[h] != '0;
  end

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perm_wr_valid_o |-> $onehot0(
      host_granted
  ));
  a_load_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perm_wr_valid_o && word_q != '0 |-> $past(
      perm_wr_valid_o
  ) && $past(
      word_q
  ) + 1'b1 == word_q);
`endif

endmodule
