// Key manager

module hf_key_mgr
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Staging registers, K1 words 0 to 3 then K2 words 0 to 3
    input logic                     stage_wr_valid_i,
    input logic [              2:0] stage_wr_index_i,
    input logic [HF_APB_DATA_W-1:0] stage_wr_data_i,

    // Commit with go, and the command path's own busy
    input  logic           cmd_valid_i,
    input  hf_key_cmd_t    cmd_i,
    input  logic           path_busy_i,
    output logic           busy_o,
    output hf_key_status_t status_o,
    output logic           event_valid_o,
    output hf_event_t      event_o,

    // Extents given out and released per key ID
    input logic                   ext_inc_valid_i,
    input logic [HF_KEY_ID_W-1:0] ext_inc_id_i,
    input logic                   ext_dec_valid_i,
    input logic [HF_KEY_ID_W-1:0] ext_dec_id_i,

    // Key IDs in flight in any subchannel
    input logic [Cfg.KeyIds-1:0] key_busy_i,

    // Copy writes to every subchannel
    output logic       key_wr_valid_o,
    output hf_key_wr_t key_wr_o,

    // State per key ID
    output hf_key_info_t [Cfg.KeyIds-1:0]                info_o,
    output logic         [Cfg.KeyIds-1:0]                key_valid_o,
    output logic         [Cfg.KeyIds-1:0][HF_HOST_W-1:0] key_owner_o
);
  import hf_aes_pkg::*;

  localparam int unsigned KeyIds = Cfg.KeyIds;
  localparam int unsigned KeyAddrW = (KeyIds > 1) ? $clog2(KeyIds) : 1;
  localparam int unsigned StageWords = 2 * HF_KEY_DATA_WORDS;
  localparam int unsigned RoundW = $clog2(AES_ROUNDS + 1);
  localparam int unsigned MaxExtents = HF_EXTENTS;

  typedef enum logic [1:0] {
    KEY_IDLE,
    KEY_RUN,
    KEY_WRITE,
    KEY_FINISH
  } key_state_e;

  key_state_e state_q;
  hf_key_cmd_t cmd_q;
  logic [StageWords-1:0][HF_APB_DATA_W-1:0] stage_q;
  aes_block_t k1_q;
  aes_block_t k2_q;
  aes_block_t round_key_q;
  logic [RoundW-1:0] round_q;
  hf_key_status_t status_q;

  logic [KeyIds-1:0] valid_q;
  logic [KeyIds-1:0][HF_HOST_W-1:0] owner_q;
  logic [KeyIds-1:0][HF_KEY_EXT_CNT_W-1:0] extents_q;

  logic refuse;
  logic take;
  hf_key_why_e refuse_why;
  logic cmd_in_range;
  logic [KeyAddrW-1:0] cmd_index;
  logic [KeyAddrW-1:0] run_index;
  logic derived;
  logic run_done;

  // Check the command at its commit
  assign cmd_in_range = 32'(cmd_i.id) < KeyIds;
  assign cmd_index = cmd_i.id[KeyAddrW-1:0];
  assign run_index = cmd_q.id[KeyAddrW-1:0];

  always_comb begin
    refuse_why = HF_KEY_WHY_DONE;
    if (path_busy_i || state_q != KEY_IDLE) begin
      refuse_why = HF_KEY_WHY_BUSY;
    end else if (cmd_i.id == '0 || !cmd_in_range) begin
      refuse_why = HF_KEY_WHY_ZERO;
    end else if (extents_q[cmd_index] != '0) begin
      refuse_why = HF_KEY_WHY_IN_USE;
    end else if (cmd_i.op == HF_KEY_LOAD && 32'(cmd_i.owner) >= Cfg.NumHosts) begin
      refuse_why = HF_KEY_WHY_OWNER;
    end
  end

  assign refuse = cmd_valid_i && refuse_why != HF_KEY_WHY_DONE;
  assign take = cmd_valid_i && refuse_why == HF_KEY_WHY_DONE;

  // Write the copies once the round key is derived and no subchannel holds the key ID
  assign derived = cmd_q.op == HF_KEY_ERASE || round_q == RoundW'(AES_ROUNDS);
  assign run_done = state_q == KEY_RUN && derived && !key_busy_i[run_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KEY_IDLE;
      cmd_q   <= '0;
      round_q <= '0;
    end else begin
      unique case (state_q)
        KEY_IDLE: begin
          if (take) begin
            state_q <= KEY_RUN;
            cmd_q   <= cmd_i;
            round_q <= '0;
          end
        end
        KEY_RUN: begin
          if (!derived) round_q <= round_q + 1'b1;
          if (run_done) state_q <= KEY_WRITE;
        end
        KEY_WRITE: state_q <= KEY_FINISH;
        // Hold the end for one cycle when a refusal takes the event port
        KEY_FINISH: if (!refuse) state_q <= KEY_IDLE;
        default: state_q <= KEY_IDLE;
      endcase
    end
  end

  // Clear the staging registers at every commit, taken or refused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (cmd_valid_i) begin
      stage_q <= '0;
    end else if (stage_wr_valid_i) begin
      stage_q[stage_wr_index_i] <= stage_wr_data_i;
    end
  end

  // Copy the keys of a taken command and step the key expansion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_q        <= '0;
      k2_q        <= '0;
      round_key_q <= '0;
    end else if (take) begin
      k1_q        <= stage_q[HF_KEY_DATA_WORDS-1:0];
      k2_q        <= stage_q[StageWords-1:HF_KEY_DATA_WORDS];
      round_key_q <= stage_q[HF_KEY_DATA_WORDS-1:0];
    end else if (state_q == KEY_RUN && !derived) begin
      round_key_q <= key_expand(round_key_q, AES_RCON[round_q+1'b1]);
    end else if (state_q == KEY_FINISH) begin
      k1_q        <= '0;
      k2_q        <= '0;
      round_key_q <= '0;
    end
  end

  // Broadcast the copy write, zero keys for an erase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_wr_valid_o <= 1'b0;
      key_wr_o       <= '0;
    end else begin
      key_wr_valid_o <= run_done;
      if (run_done) begin
        key_wr_o.id <= cmd_q.id;
        if (cmd_q.op == HF_KEY_LOAD) begin
          key_wr_o.k1      <= k1_q;
          key_wr_o.k2      <= k2_q;
          key_wr_o.dec_key <= round_key_q;
        end else begin
          key_wr_o.k1      <= '0;
          key_wr_o.k2      <= '0;
          key_wr_o.dec_key <= '0;
        end
      end else begin
        key_wr_o <= '0;
      end
    end
  end

  // Update valid and owner with the copy write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      owner_q <= '0;
    end else if (run_done) begin
      valid_q[run_index] <= cmd_q.op == HF_KEY_LOAD;
      owner_q[run_index] <= cmd_q.op == HF_KEY_LOAD ? cmd_q.owner : '0;
    end
  end

  // Count the extents that hold each key ID
  for (genvar k = 0; k < KeyIds; k++) begin : gen_extents
    logic inc;
    logic dec;
    assign inc = ext_inc_valid_i && ext_inc_id_i == HF_KEY_ID_W'(k);
    assign dec = ext_dec_valid_i && ext_dec_id_i == HF_KEY_ID_W'(k);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        extents_q[k] <= '0;
      end else if (inc && !dec) begin
        extents_q[k] <= extents_q[k] + 1'b1;
      end else if (dec && !inc) begin
        extents_q[k] <= extents_q[k] - 1'b1;
      end
    end

    assign info_o[k].valid   = valid_q[k];
    assign info_o[k].owner   = owner_q[k];
    assign info_o[k].extents = extents_q[k];
  end

  assign key_valid_o = valid_q;
  assign key_owner_o = owner_q;

  // Report busy, the end and the last reason
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (take) begin
      status_q      <= '0;
      status_q.busy <= 1'b1;
    end else if (refuse && refuse_why == HF_KEY_WHY_BUSY) begin
      status_q.error <= 1'b1;
      status_q.why   <= HF_KEY_WHY_BUSY;
    end else if (refuse) begin
      status_q.busy  <= 1'b0;
      status_q.done  <= 1'b1;
      status_q.error <= 1'b1;
      status_q.why   <= refuse_why;
    end else if (state_q == KEY_FINISH) begin
      status_q.busy <= 1'b0;
      status_q.done <= 1'b1;
    end
  end

  assign status_o = status_q;
  assign busy_o   = state_q != KEY_IDLE;

  // Raise one event per command, a refusal first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_o       <= '0;
    end else begin
      event_valid_o <= refuse || state_q == KEY_FINISH;
      event_o       <= '0;
      event_o.kind  <= HF_EV_KEY_CMD;
      if (refuse) begin
        event_o.info[5:0]   <= cmd_i.id;
        event_o.info[8]     <= cmd_i.op;
        event_o.info[14:12] <= refuse_why;
      end else if (state_q == KEY_FINISH) begin
        event_o.info[5:0] <= cmd_q.id;
        event_o.info[8]   <= cmd_q.op;
        if (cmd_q.op == HF_KEY_LOAD) event_o.hosts <= HF_MAX_HOSTS'(1) << cmd_q.owner;
      end
    end
  end

`ifndef SYNTHESIS
  a_key_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_done |-> extents_q[run_index] == '0 && !key_busy_i[run_index]);
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_wr_valid_o |=> !key_wr_valid_o);
  a_write_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_wr_valid_o |-> key_wr_o.id != '0 && 32'(key_wr_o.id) < KeyIds);
  a_busy_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_o.busy |-> busy_o);
  a_no_extent_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> !(ext_inc_valid_i && ext_inc_id_i == cmd_q.id) &&
      !(ext_dec_valid_i && ext_dec_id_i == cmd_q.id));
  a_ext_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ext_inc_valid_i |-> ext_inc_id_i != '0 && 32'(ext_inc_id_i) < KeyIds) and
      (ext_dec_valid_i |-> ext_dec_id_i != '0 && 32'(ext_dec_id_i) < KeyIds));
  a_inc_valid_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_inc_valid_i |-> valid_q[ext_inc_id_i[KeyAddrW-1:0]]);
  a_ext_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_dec_valid_i && !(ext_inc_valid_i && ext_inc_id_i == ext_dec_id_i) |->
      extents_q[ext_dec_id_i[KeyAddrW-1:0]] != '0);
  a_ext_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_inc_valid_i |-> 32'(extents_q[ext_inc_id_i[KeyAddrW-1:0]]) < MaxExtents);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {stage_wr_valid_i, cmd_valid_i, path_busy_i, ext_inc_valid_i, ext_dec_valid_i, key_busy_i}
  ));
`endif

endmodule
