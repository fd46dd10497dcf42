// Tracker entry harness

module hf_fv_tracker
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free choices of the environment
    input logic [1:0] take_any_i,
    input logic [1:0] done_any_i,
    input logic [1:0][2:0] done_entry_i,
    input logic drop_any_i,
    input logic [2:0] drop_entry_i,
    input logic snap_start_i,
    input logic [1:0] snap_hosts_i,
    input logic [2:0] watch_entry_i
);

  localparam hf_cfg_t Cfg = '{
      NumHosts: 2,
      NumSubch: 1,
      IngressDepth: 4,
      RspCreditMax: 4,
      ErrRspDepth: 2,
      TrkEntries: 8,
      TrkBanks: 2,
      TrkReserved: 1,
      TrkHostMax: 4,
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
      ExtentMgrEn: 1'b0,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam int unsigned Hosts = Cfg.NumHosts;
  localparam int unsigned Entries = Cfg.TrkEntries;

  logic [Hosts-1:0] offer_valid;
  logic [Hosts-1:0][HF_ENTRY_W-1:0] offer_entry;
  logic [Hosts-1:0] take;
  logic [0:0][1:0] done_valid;
  logic [0:0][1:0][HF_ENTRY_W-1:0] done_entry;
  logic [0:0][1:0][HF_HOST_W-1:0] done_host;
  logic [0:0] drop_valid;
  logic [0:0][HF_ENTRY_W-1:0] drop_entry;
  logic [0:0][HF_HOST_W-1:0] drop_host;
  logic snap_empty;
  logic [Hosts-1:0] snap_holders;

  // Reference state of every entry. An entry named by a done mark or a drop
  // is released, and it is free again one cycle later.
  logic [Entries-1:0] live_q;
  logic [Entries-1:0] owner_q;
  logic [Entries-1:0] done_q;
  logic [Entries-1:0] released_q;
  logic [Entries-1:0] pending_q;
  logic watch_q;
  logic [2:0] watch_entry_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Take offers, and release live entries that no release has named yet
  always_comb begin
    for (int unsigned host = 0; host < Hosts; host++) begin
      take[host] = take_any_i[host] && offer_valid[host];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      done_valid[0][k] = done_any_i[k] && live_q[done_entry_i[k]] && !released_q[done_entry_i[k]];
      done_entry[0][k] = HF_ENTRY_W'(done_entry_i[k]);
      done_host[0][k]  = HF_HOST_W'(owner_q[done_entry_i[k]]);
    end
    drop_valid[0] = drop_any_i && live_q[drop_entry_i] && !released_q[drop_entry_i];
    drop_entry[0] = HF_ENTRY_W'(drop_entry_i);
    drop_host[0]  = HF_HOST_W'(owner_q[drop_entry_i]);
  end

  // A subchannel releases an entry once, so the three ports name three entries
  always_comb begin
    if (done_valid[0][0] && done_valid[0][1]) assume (done_entry_i[0] != done_entry_i[1]);
    if (done_valid[0][0] && drop_valid[0]) assume (done_entry_i[0] != drop_entry_i);
    if (done_valid[0][1] && drop_valid[0]) assume (done_entry_i[1] != drop_entry_i);
  end

  // Watch one entry, chosen once
  always_ff @(posedge clk_i) begin
    if (!started_q) watch_entry_q <= watch_entry_i;
  end

  hf_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .offer_valid_o (offer_valid),
      .offer_entry_o (offer_entry),
      .take_i        (take),
      .take_data_i   ('0),
      .take_mask_i   ('0),
      .rd_req_i      ('0),
      .rd_entry_i    ('0),
      .rd_gnt_o      (),
      .rd_valid_o    (),
      .rd_src_o      (),
      .rd_data_o     (),
      .rd_mask_o     (),
      .done_valid_i  (done_valid),
      .done_entry_i  (done_entry),
      .done_host_i   (done_host),
      .drop_valid_i  (drop_valid),
      .drop_entry_i  (drop_entry),
      .drop_host_i   (drop_host),
      .snap_start_i  (snap_start_i),
      .snap_hosts_i  (snap_hosts_i),
      .snap_empty_o  (snap_empty),
      .snap_holders_o(snap_holders)
  );

  // Follow takes, releases, frees and completions
  logic [Entries-1:0] taken_now;
  logic [Entries-1:0] released_now;
  logic [Entries-1:0] done_now;
  logic watch_live;
  logic watch_member;
  always_comb begin
    taken_now = '0;
    released_now = '0;
    done_now = '0;
    for (int unsigned host = 0; host < Hosts; host++) begin
      if (take[host]) taken_now[offer_entry[host][2:0]] = 1'b1;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (done_valid[0][k]) begin
        done_now[done_entry_i[k]] = 1'b1;
        released_now[done_entry_i[k]] = 1'b1;
      end
    end
    if (drop_valid[0]) released_now[drop_entry_i] = 1'b1;
    watch_live = live_q[watch_entry_q] || taken_now[watch_entry_q];
    watch_member = watch_live && !(done_q[watch_entry_q] && !taken_now[watch_entry_q]) &&
                   !pending_q[watch_entry_q] && snap_hosts_i[owner_q[watch_entry_q]];
    for (int unsigned host = 0; host < Hosts; host++) begin
      if (take[host] && offer_entry[host][2:0] == watch_entry_q) begin
        watch_member = snap_hosts_i[host];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      owner_q    <= '0;
      done_q     <= '0;
      released_q <= '0;
      pending_q  <= '0;
      watch_q    <= 1'b0;
    end else begin
      live_q     <= (live_q & ~pending_q) | taken_now;
      done_q     <= (done_q | done_now) & ~pending_q & ~taken_now;
      released_q <= (released_q | released_now) & ~pending_q;
      pending_q  <= released_now;
      for (int unsigned host = 0; host < Hosts; host++) begin
        if (take[host]) owner_q[offer_entry[host][2:0]] <= host[0];
      end
      if (snap_start_i) watch_q <= watch_member;
      if (done_now[watch_entry_q] || pending_q[watch_entry_q]) watch_q <= 1'b0;
    end
  end

  // Check allocation, the free entries and the snapshot
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (take[0]) begin
        a_take_range_0 : assert (offer_entry[0] < HF_ENTRY_W'(Entries));
        a_take_free_0 : assert (!live_q[offer_entry[0][2:0]]);
      end
      if (take[1]) begin
        a_take_range_1 : assert (offer_entry[1] < HF_ENTRY_W'(Entries));
        a_take_free_1 : assert (!live_q[offer_entry[1][2:0]]);
      end
      if (take[0] && take[1]) begin
        a_take_distinct : assert (offer_entry[0] != offer_entry[1]);
      end
      a_free_match : assert (u_tracker.free_q == ~live_q);
      a_snap_holds : assert (!watch_q || !snap_empty);
    end
  end

  // Show that the checked cases are reached
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_two_takes : cover (take[0] && take[1]);
      c_take_and_free : cover (take[0] && pending_q != '0);
      c_three_frees : cover ($countones(pending_q & ~owner_q) == 3);
      c_watch_held : cover (watch_q && done_valid[0][0]);
    end
  end

endmodule
