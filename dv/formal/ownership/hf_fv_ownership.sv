// Extent ownership harness

module hf_fv_ownership
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free choices of the environment
    input logic                             load_pick_i,
    input logic                             load_end_i,
    input logic        [HF_PERM_ADDR_W-1:0] load_addr_i,
    input logic        [       HF_HOST_W:0] load_owner_i,
    input logic                             cmd_valid_i,
    input hf_ext_cmd_t                      cmd_i,
    input logic        [   HF_PERIOD_W-1:0] release_timeout_i,
    input logic                             snap_empty_i,
    input logic        [               1:0] snap_holders_i
);

  localparam hf_cfg_t Cfg = '{
      NumHosts: 2,
      NumSubch: 1,
      IngressDepth: 4,
      RspCreditMax: 4,
      ErrRspDepth: 2,
      TrkEntries: 16,
      TrkBanks: 2,
      TrkReserved: 1,
      TrkHostMax: 8,
      HostQDepth: 3,
      RdCtx: 4,
      WrCtx: 4,
      RdCtxHostCap: 3,
      WrCtxHostCap: 3,
      RdCtxRsv: 1,
      WrCtxRsv: 1,
      PendingDepth: 1,
      CplDepth: 4,
      TimeoutPrescale: 16,
      TimeoutTicks: 15,
      EventDepth: 4,
      PoisonDepth: 4,
      SpareInFlight: 1,
      ScrubEn: 1'b0,
      SparingEn: 1'b0,
      ExtentMgrEn: 1'b1,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam int unsigned Hosts = Cfg.NumHosts;
  localparam int unsigned Slots = HF_PERM_PER_WORD;

  logic ready;
  logic load_valid;
  logic loading_q;
  logic perm_wr_valid;
  logic cmd_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] cmd_wr_addr;
  logic [HF_PERM_WORD_W-1:0] cmd_wr_mask;
  logic [Hosts-1:0][HF_PERM_WORD_W-1:0] cmd_wr_data;
  logic [HF_PERM_ADDR_W-1:0] perm_wr_addr;
  logic [HF_PERM_WORD_W-1:0] perm_wr_mask;
  logic [Hosts-1:0][HF_PERM_WORD_W-1:0] perm_wr_data;
  logic revoke_valid;
  logic [HF_EXT_W-1:0] revoke_ext;
  hf_ext_status_t status;
  logic event_valid;
  hf_event_t event_rec;
  logic snap_start;
  logic [Hosts-1:0] snap_hosts;

  // Permission copies of the watched word, as the firewalls hold them
  logic [Hosts-1:0][HF_PERM_WORD_W-1:0] copy_q;
  logic loaded_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // The tracker names holders exactly while its snapshot is not empty
  always_comb begin
    assume (snap_empty_i == (snap_holders_i == '0));
  end

  // Load a static partition of any words and owners, then open for commands
  // once the watched word is loaded. The pool map's sweep of all 512 words is
  // replaced by this load, because the table model keeps only the watched word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) loading_q <= 1'b1;
    else if (load_end_i && loaded_q) loading_q <= 1'b0;
  end

  assign load_valid = loading_q && load_pick_i;
  assign ready = !loading_q;

  always_comb begin
    if (load_owner_i[HF_HOST_W]) assume (load_owner_i[HF_HOST_W-1:0] < HF_HOST_W'(Hosts));
  end

  hf_ext_mgr #(
      .Cfg(Cfg)
  ) u_ext_mgr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_valid_i     (load_valid),
      .load_addr_i      (load_addr_i),
      .load_owner_i     (load_owner_i),
      .ready_i          (ready),
      .perm_wr_valid_o  (cmd_wr_valid),
      .perm_wr_addr_o   (cmd_wr_addr),
      .perm_wr_mask_o   (cmd_wr_mask),
      .perm_wr_data_o   (cmd_wr_data),
      .revoke_valid_o   (revoke_valid),
      .revoke_ext_o     (revoke_ext),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .release_timeout_i(release_timeout_i),
      .status_o         (status),
      .event_valid_o    (event_valid),
      .event_o          (event_rec),
      .snap_start_o     (snap_start),
      .snap_hosts_o     (snap_hosts),
      .snap_empty_i     (snap_empty_i),
      .snap_holders_i   (snap_holders_i)
  );

  // Write the copies as the pool map does, the owner read-write and every
  // other host nothing
  always_comb begin
    perm_wr_valid = load_valid || cmd_wr_valid;
    perm_wr_addr  = load_valid ? load_addr_i : cmd_wr_addr;
    perm_wr_mask  = load_valid ? '1 : cmd_wr_mask;
    for (int unsigned host = 0; host < Hosts; host++) begin
      perm_wr_data[host] = cmd_wr_data[host];
      if (load_valid) begin
        perm_wr_data[host] = (load_owner_i[HF_HOST_W] &&
                              load_owner_i[HF_HOST_W-1:0] == HF_HOST_W'(host)) ?
                             {HF_PERM_PER_WORD{HF_PERM_RW}} : {HF_PERM_PER_WORD{HF_PERM_NONE}};
      end
    end
  end

  // Apply every write of the watched word to the copies
  logic watched_write;
  assign watched_write = perm_wr_valid && perm_wr_addr == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (watched_write) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watched_write) begin
      for (int unsigned host = 0; host < Hosts; host++) begin
        copy_q[host] <= (copy_q[host] & ~perm_wr_mask) | (perm_wr_data[host] & perm_wr_mask);
      end
    end
  end

  // Classify the copies of every slot
  logic [Slots-1:0] conflict;
  logic [Slots-1:0] illegal;
  logic [Slots-1:0] granted;
  logic [Slots-1:0] grant_new;
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic [1:0] perm0;
      logic [1:0] perm1;
      logic [1:0] new0;
      logic [1:0] new1;
      perm0 = copy_q[0][2*slot+:2];
      perm1 = copy_q[1][2*slot+:2];
      new0 = perm_wr_data[0][2*slot+:2];
      new1 = perm_wr_data[1][2*slot+:2];
      conflict[slot] = (perm0 == HF_PERM_RW && perm1 != HF_PERM_NONE) ||
                       (perm1 == HF_PERM_RW && perm0 != HF_PERM_NONE);
      illegal[slot] = perm0 == 2'b10 || perm1 == 2'b10;
      granted[slot] = perm0 != HF_PERM_NONE || perm1 != HF_PERM_NONE;
      grant_new[slot] = watched_write && ready && perm_wr_mask[2*slot] &&
                        (new0 != HF_PERM_NONE || new1 != HF_PERM_NONE);
    end
  end

  // A completed release of a watched extent
  logic release_done;
  logic [3:0] release_slot;
  assign release_done = event_valid && event_rec.kind == HF_EV_EXT_DONE &&
                        event_rec.info[HF_EXT_W-1:4] == '0;
  assign release_slot = event_rec.info[3:0];

  // Check exclusive copies, grants of free extents and revoke before free
  always_ff @(posedge clk_i) begin
    if (rst_ni && loaded_q) begin
      a_exclusive : assert (conflict == '0);
      a_legal_perm : assert (illegal == '0);
      a_grant_free : assert ((grant_new & granted) == '0);
      if (release_done) begin
        a_revoked_when_free : assert (!granted[release_slot]);
      end
    end
  end

  // Show that the checked cases are reached
  always_ff @(posedge clk_i) begin
    if (rst_ni && loaded_q) begin
      c_release_done : cover (release_done);
      c_grant_after_load : cover (grant_new != '0);
      c_shared_pair : cover (copy_q[0][1:0] == HF_PERM_RO && copy_q[1][1:0] == HF_PERM_RO);
    end
  end

endmodule
