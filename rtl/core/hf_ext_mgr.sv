// Dynamic extent manager

module hf_ext_mgr
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Static partition load, one owner for all extents of a word
    input logic                      load_valid_i,
    input logic [HF_PERM_ADDR_W-1:0] load_addr_i,
    input logic [       HF_HOST_W:0] load_owner_i,
    input logic                      ready_i,

    // Commands and settings
    input  logic                             cmd_valid_i,
    input  hf_ext_cmd_t                      cmd_i,
    input  logic           [HF_PERIOD_W-1:0] release_timeout_i,
    output hf_ext_status_t                   status_o,
    output logic                             event_valid_o,
    output hf_event_t                        event_o,

    // Permission copy updates
    output logic                                          perm_wr_valid_o,
    output logic [HF_PERM_ADDR_W-1:0]                     perm_wr_addr_o,
    output logic [HF_PERM_WORD_W-1:0]                     perm_wr_mask_o,
    output logic [  Cfg.NumHosts-1:0][HF_PERM_WORD_W-1:0] perm_wr_data_o,
    output logic                                          revoke_valid_o,
    output logic [      HF_EXT_W-1:0]                     revoke_ext_o,

    // Release snapshot
    output logic                    snap_start_o,
    output logic [Cfg.NumHosts-1:0] snap_hosts_o,
    input  logic                    snap_empty_i,
    input  logic [Cfg.NumHosts-1:0] snap_holders_i
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned SlotW = $clog2(HF_PERM_PER_WORD);
  localparam int unsigned Words = 1 << HF_PERM_ADDR_W;

  typedef enum logic [1:0] {
    EXT_FREE      = 2'd0,
    EXT_OWNED     = 2'd1,
    EXT_SHARED    = 2'd2,
    EXT_RELEASING = 2'd3
  } ext_state_e;

  typedef struct packed {
    ext_state_e           state;
    logic [HF_HOST_W-1:0] owner;
    logic [NumHosts-1:0]  share;
  } ext_entry_t;

  localparam int unsigned EntryW = $bits(ext_entry_t);
  localparam int unsigned TableW = HF_PERM_PER_WORD * EntryW;

  typedef enum logic [2:0] {
    MGR_IDLE,
    MGR_CHECK,
    MGR_APPLY,
    MGR_SNAP,
    MGR_DRAIN
  } mgr_state_e;

  mgr_state_e state_q;
  mgr_state_e state_d;
  // Key IDs of extents are not kept before the key manager is built
  /* verilator lint_off UNUSEDSIGNAL */
  hf_ext_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TableW-1:0] word_q;
  logic [TableW-1:0] word_d;
  logic [NumHosts-1:0][1:0] perm_q;
  logic [NumHosts-1:0][1:0] perm_d;
  logic [NumHosts-1:0] hosts_q;
  logic [NumHosts-1:0] hosts_d;
  logic [HF_PERIOD_W-1:0] count_q;
  hf_ext_status_t status_q;
  hf_ext_status_t status_d;

  logic accept;
  logic refuse;
  logic [SlotW-1:0] cmd_slot;
  logic [HF_PERM_ADDR_W-1:0] cmd_word;
  logic [NumHosts-1:0] cmd_share;
  logic cmd_subch_ok;
  ext_entry_t check_entry;
  ext_entry_t new_entry;
  logic check_ok;
  logic drain_free;
  logic drain_timeout;

  logic table_req;
  logic table_we;
  logic [HF_PERM_ADDR_W-1:0] table_addr;
  logic [TableW-1:0] table_wdata;
  logic [TableW-1:0] table_rdata;
  ext_entry_t load_entry;

  logic main_valid;
  hf_event_t main_event;
  logic refuse_pending_q;
  hf_ext_op_e refuse_op_q;
  logic [HF_EXT_W-1:0] refuse_ext_q;
  logic event_valid_q;
  hf_event_t event_q;

  // Decode the command in hand
  assign cmd_slot = cmd_q.ext[SlotW-1:0];
  assign cmd_word = cmd_q.ext[HF_EXT_W-1:SlotW];
  assign cmd_share = cmd_q.share[NumHosts-1:0];
  assign cmd_subch_ok = 32'(cmd_q.ext[HF_EXT_W-1:HF_EXT_SLOT_W]) < Cfg.NumSubch;

  // Take one command at a time, and only after the load
  assign accept = cmd_valid_i && ready_i && state_q == MGR_IDLE;
  assign refuse = cmd_valid_i && !accept;

  // Read the entry the table holds
  assign check_entry = table_rdata[EntryW*cmd_slot+:EntryW];

  // Decide whether the table state allows the command
  always_comb begin
    check_ok = 1'b0;
    new_entry = check_entry;
    perm_d = '0;
    hosts_d = '0;
    unique case (cmd_q.op)
      HF_EXT_ADD: begin
        check_ok = check_entry.state == EXT_FREE && 32'(cmd_q.owner) < NumHosts;
        new_entry.state = EXT_OWNED;
        new_entry.owner = cmd_q.owner;
        new_entry.share = '0;
        for (int unsigned h = 0; h < NumHosts; h++) begin
          if (cmd_q.owner == HF_HOST_W'(h)) perm_d[h] = HF_PERM_RW;
        end
      end
      HF_EXT_SHARE: begin
        check_ok = check_entry.state == EXT_FREE && cmd_share != '0;
        new_entry.state = EXT_SHARED;
        new_entry.owner = '0;
        new_entry.share = cmd_share;
        for (int unsigned h = 0; h < NumHosts; h++) begin
          if (cmd_share[h]) perm_d[h] = HF_PERM_RO;
        end
      end
      HF_EXT_RELEASE: begin
        // A releasing extent keeps its owner or share mask, so a release that timed out
        // can be run again on the hosts that held it
        check_ok = check_entry.state != EXT_FREE;
        new_entry.state = EXT_RELEASING;
        if (check_entry.state == EXT_SHARED || check_entry.share != '0) begin
          hosts_d = check_entry.share;
        end else begin
          for (int unsigned h = 0; h < NumHosts; h++) begin
            if (check_entry.owner == HF_HOST_W'(h)) hosts_d[h] = 1'b1;
          end
        end
      end
      default: check_ok = 1'b0;
    endcase
    check_ok = check_ok && cmd_subch_ok;
  end

  // Wait for the snapshot to drain or for the release timeout
  assign drain_free = state_q == MGR_DRAIN && snap_empty_i;
  assign drain_timeout = state_q == MGR_DRAIN && !snap_empty_i && count_q >= release_timeout_i;

  // Step the command
  always_comb begin
    state_d  = state_q;
    word_d   = word_q;
    status_d = status_q;
    unique case (state_q)
      MGR_IDLE: begin
        if (accept) begin
          state_d = MGR_CHECK;
          status_d = '0;
          status_d.busy = 1'b1;
        end
      end
      MGR_CHECK: begin
        word_d = table_rdata;
        word_d[EntryW*cmd_slot+:EntryW] = new_entry;
        if (check_ok) begin
          state_d = MGR_APPLY;
        end else begin
          state_d = MGR_IDLE;
          status_d.busy = 1'b0;
          status_d.done = 1'b1;
          status_d.error = 1'b1;
        end
      end
      MGR_APPLY: begin
        if (cmd_q.op == HF_EXT_RELEASE) begin
          state_d = MGR_SNAP;
        end else begin
          state_d = MGR_IDLE;
          status_d.busy = 1'b0;
          status_d.done = 1'b1;
        end
      end
      MGR_SNAP: state_d = MGR_DRAIN;
      MGR_DRAIN: begin
        if (drain_free || drain_timeout) begin
          state_d = MGR_IDLE;
          status_d.busy = 1'b0;
          status_d.done = 1'b1;
        end
        if (drain_free) begin
          word_d[EntryW*cmd_slot+:EntryW] = '0;
        end
        if (drain_timeout) begin
          status_d.timeout = 1'b1;
          status_d.holders = HF_MAX_HOSTS'(snap_holders_i);
        end
      end
      default:  state_d = MGR_IDLE;
    endcase

    // A command refused while another runs only flags the error
    if (refuse) status_d.error = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= MGR_IDLE;
      status_q <= '0;
      count_q  <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      if (state_q == MGR_DRAIN) count_q <= count_q + 1'b1;
      else count_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) cmd_q <= cmd_i;
    if (state_q == MGR_CHECK) begin
      perm_q  <= perm_d;
      hosts_q <= hosts_d;
    end
    word_q <= word_d;
  end

  assign status_o = status_q;

  // Authoritative table, loaded by the sweep and then owned by the commands
  always_comb begin
    load_entry       = '0;
    load_entry.state = load_owner_i[HF_HOST_W] ? EXT_OWNED : EXT_FREE;
    load_entry.owner = load_owner_i[HF_HOST_W-1:0];
  end

  always_comb begin
    table_req   = 1'b0;
    table_we    = 1'b0;
    table_addr  = cmd_word;
    table_wdata = word_q;
    if (load_valid_i) begin
      table_req   = 1'b1;
      table_we    = 1'b1;
      table_addr  = load_addr_i;
      table_wdata = {HF_PERM_PER_WORD{load_entry}};
    end else if (accept) begin
      table_req  = 1'b1;
      table_addr = cmd_i.ext[HF_EXT_W-1:SlotW];
    end else if (state_q == MGR_APPLY || drain_free) begin
      table_req   = 1'b1;
      table_we    = 1'b1;
      table_wdata = word_d;
    end
  end

  hf_ram_1p #(
      .Depth(Words),
      .Width(TableW)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (table_req),
      .we_i   (table_we),
      .addr_i (table_addr),
      .wdata_i(table_wdata),
      .rdata_o(table_rdata)
  );

  // Write every host's copy in the apply cycle, and revoke with it
  assign perm_wr_valid_o = state_q == MGR_APPLY;
  assign perm_wr_addr_o  = cmd_word;
  assign perm_wr_mask_o  = HF_PERM_WORD_W'(2'b11) << (2 * cmd_slot);

  for (genvar h = 0; h < NumHosts; h++) begin : gen_perm
    assign perm_wr_data_o[h] = HF_PERM_WORD_W'(perm_q[h]) << (2 * cmd_slot);
  end

  assign revoke_valid_o = state_q == MGR_APPLY && cmd_q.op == HF_EXT_RELEASE;
  assign revoke_ext_o   = cmd_q.ext;

  // Take the snapshot the cycle after the revoke
  assign snap_start_o   = state_q == MGR_SNAP;
  assign snap_hosts_o   = hosts_q;

  // Form the completion and error events
  always_comb begin
    main_valid = 1'b0;
    main_event = '0;
    main_event.subch = cmd_q.ext[HF_EXT_W-1:HF_EXT_SLOT_W];
    main_event.info = HF_EVENT_INFO_W'({cmd_q.op, 3'b000, cmd_q.ext});
    if (state_q == MGR_CHECK && !check_ok) begin
      main_valid = 1'b1;
      main_event.kind = HF_EV_EXT_ERR;
    end else if (drain_free) begin
      main_valid = 1'b1;
      main_event.kind = HF_EV_EXT_DONE;
      main_event.hosts = HF_MAX_HOSTS'(hosts_q);
    end else if (drain_timeout) begin
      main_valid = 1'b1;
      main_event.kind = HF_EV_EXT_TIMEOUT;
      main_event.hosts = HF_MAX_HOSTS'(snap_holders_i);
    end
  end

  function automatic hf_event_t refusal(hf_ext_op_e op, logic [HF_EXT_W-1:0] ext);
    hf_event_t event_rec;
    event_rec = '0;
    event_rec.kind = HF_EV_EXT_ERR;
    event_rec.subch = ext[HF_EXT_W-1:HF_EXT_SLOT_W];
    event_rec.info = HF_EVENT_INFO_W'({op, 3'b000, ext});
    return event_rec;
  endfunction

  // Hold a refusal for one cycle when it meets a completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      refuse_pending_q <= 1'b0;
    end else begin
      event_valid_q <= main_valid || refuse_pending_q || refuse;
      if (main_valid) refuse_pending_q <= refuse_pending_q || refuse;
      else if (refuse_pending_q) refuse_pending_q <= refuse;
      else refuse_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_valid) begin
      event_q <= main_event;
    end else if (refuse_pending_q) begin
      event_q <= refusal(refuse_op_q, refuse_ext_q);
    end else if (refuse) begin
      event_q <= refusal(cmd_i.op, cmd_i.ext);
    end
    if (refuse && (main_valid || refuse_pending_q)) begin
      refuse_op_q  <= cmd_i.op;
      refuse_ext_q <= cmd_i.ext;
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

`ifndef SYNTHESIS
  a_busy_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_o.busy == (state_q != MGR_IDLE));
  a_one_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) revoke_valid_o |-> $past(
      state_q == MGR_CHECK
  ) && !$past(
      snap_start_o
  ));
  a_snap_after_revoke :
  assert property (@(posedge clk_i) disable iff (!rst_ni) revoke_valid_o |=> snap_start_o);
  a_grant_only_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perm_wr_valid_o && cmd_q.op != HF_EXT_RELEASE |-> $past(
      check_entry.state
  ) == EXT_FREE);
  a_owned_unshared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == MGR_CHECK && check_entry.state == EXT_OWNED |-> check_entry.share == '0);
  a_release_holders :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == MGR_CHECK && check_ok && cmd_q.op == HF_EXT_RELEASE |-> hosts_d != '0);
  a_revoke_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) revoke_valid_o |-> perm_q == '0);
  a_no_load_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i |-> state_q == MGR_IDLE);
  a_refusal_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(main_valid && refuse_pending_q && refuse));
  a_timeout_holders :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_timeout |-> snap_holders_i != '0 && (snap_holders_i & ~hosts_q) == '0);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cmd_valid_i, snap_empty_i, state_q}
  ));

  // A release clears every copy, then takes its snapshot, and frees the
  // extent only from the drain wait
  a_release_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == MGR_APPLY && cmd_q.op == HF_EXT_RELEASE |->
      revoke_valid_o && perm_wr_valid_o && perm_wr_data_o == '0 ##1 snap_start_o ##1
      state_q == MGR_DRAIN);
  a_free_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_free |-> cmd_q.op == HF_EXT_RELEASE && $past(
      state_q
  ) inside {MGR_SNAP, MGR_DRAIN});
`endif

endmodule
