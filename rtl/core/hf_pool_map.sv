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

    // Extent commands, status and events
    input  logic                             cmd_valid_i,
    input  hf_ext_cmd_t                      cmd_i,
    input  logic           [HF_PERIOD_W-1:0] release_timeout_i,
    output hf_ext_status_t                   status_o,
    output logic                             event_valid_o,
    output hf_event_t                        event_o,

    // Release snapshot
    output logic                    snap_start_o,
    output logic [Cfg.NumHosts-1:0] snap_hosts_o,
    input  logic                    snap_empty_i,
    input  logic [Cfg.NumHosts-1:0] snap_holders_i
);

  localparam int unsigned SlotW = $clog2(HF_PERM_PER_WORD);
  localparam int unsigned Words = 1 << HF_PERM_ADDR_W;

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
  logic load_valid;
  logic [Cfg.NumHosts-1:0][HF_PERM_WORD_W-1:0] load_data;

  logic cmd_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] cmd_wr_addr;
  logic [HF_PERM_WORD_W-1:0] cmd_wr_mask;
  logic [Cfg.NumHosts-1:0][HF_PERM_WORD_W-1:0] cmd_wr_data;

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

  // Give the owner read-write and every other host nothing
  assign load_valid = state_q == MAP_LOAD;

  for (genvar h = 0; h < Cfg.NumHosts; h++) begin : gen_host
    assign load_data[h] = (word_owned && word_owner[HF_HOST_W-1:0] == HF_HOST_W'(h)) ?
                          {HF_PERM_PER_WORD{HF_PERM_RW}} : {HF_PERM_PER_WORD{HF_PERM_NONE}};
  end

  // Write the copies from the sweep, then from the extent manager
  assign perm_wr_valid_o = load_valid || cmd_wr_valid;
  assign perm_wr_addr_o  = load_valid ? word_q : cmd_wr_addr;
  assign perm_wr_mask_o  = load_valid ? '1 : cmd_wr_mask;
  assign perm_wr_data_o  = load_valid ? load_data : cmd_wr_data;

  if (Cfg.ExtentMgrEn) begin : gen_ext_mgr
    hf_ext_mgr #(
        .Cfg(Cfg)
    ) u_ext_mgr (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .load_valid_i     (load_valid),
        .load_addr_i      (word_q),
        .load_owner_i     ({word_owned, word_owner[HF_HOST_W-1:0]}),
        .ready_i          (ready_o),
        .cmd_valid_i      (cmd_valid_i),
        .cmd_i            (cmd_i),
        .release_timeout_i(release_timeout_i),
        .status_o         (status_o),
        .event_valid_o    (event_valid_o),
        .event_o          (event_o),
        .perm_wr_valid_o  (cmd_wr_valid),
        .perm_wr_addr_o   (cmd_wr_addr),
        .perm_wr_mask_o   (cmd_wr_mask),
        .perm_wr_data_o   (cmd_wr_data),
        .revoke_valid_o   (revoke_valid_o),
        .revoke_ext_o     (revoke_ext_o),
        .snap_start_o     (snap_start_o),
        .snap_hosts_o     (snap_hosts_o),
        .snap_empty_i     (snap_empty_i),
        .snap_holders_i   (snap_holders_i)
    );
  end else begin : gen_static
    // Static partitions: commands are dropped and the status reads as zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_inputs = ^{cmd_valid_i, cmd_i, release_timeout_i, snap_empty_i, snap_holders_i};

    assign status_o = '0;
    assign event_valid_o = 1'b0;
    assign event_o = '0;
    assign cmd_wr_valid = 1'b0;
    assign cmd_wr_addr = '0;
    assign cmd_wr_mask = '0;
    assign cmd_wr_data = '0;
    assign revoke_valid_o = 1'b0;
    assign revoke_ext_o = '0;
    assign snap_start_o = 1'b0;
    assign snap_hosts_o = '0;
  end

`ifndef SYNTHESIS
  a_ready_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> ready_o);
  a_no_cmd_write_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_o |-> !cmd_wr_valid);
  a_no_event_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_o |-> !revoke_valid_o && !snap_start_o);
  logic [Cfg.NumHosts-1:0] host_granted;
  for (genvar h = 0; h < Cfg.NumHosts; h++) begin : gen_granted
    assign host_granted[h] = perm_wr_data_o[h] != '0;
  end

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid |-> $onehot0(host_granted));
  a_load_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid && word_q != '0 |-> $past(
      load_valid
  ) && $past(
      word_q
  ) + 1'b1 == word_q);

  // Every copy write gives an extent read-write to at most one host and then
  // nothing to any other
  logic [HF_PERM_PER_WORD-1:0] write_conflict;
  always_comb begin
    for (int unsigned slot = 0; slot < HF_PERM_PER_WORD; slot++) begin
      int unsigned writers;
      int unsigned holders;
      writers = 0;
      holders = 0;
      for (int unsigned h = 0; h < Cfg.NumHosts; h++) begin
        if (perm_wr_data_o[h][2*slot+:2] == HF_PERM_RW) writers++;
        if (perm_wr_data_o[h][2*slot+:2] != HF_PERM_NONE) holders++;
      end
      write_conflict[slot] = perm_wr_mask_o[2*slot] && writers > 0 && holders > 1;
    end
  end

  a_write_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perm_wr_valid_o |-> write_conflict == '0);
`endif

endmodule
