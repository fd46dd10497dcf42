// Pool map and extent manager unit test

module tb_hf_pool_map;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam hf_cfg_t CfgStatic = HF_CFG_MINIMAL;
  localparam int NumHosts = Cfg.NumHosts;
  localparam int NumSubch = Cfg.NumSubch;
  localparam int Entries = Cfg.TrkEntries;
  localparam int HostW = $clog2(NumHosts);
  localparam int RandomCommands = 400;
  localparam int PoolExtents = 24;
  localparam int CommandLimit = 5000;
  localparam int Slots = 1024;

  typedef enum int {
    ExtFree,
    ExtOwned,
    ExtShared,
    ExtReleasing
  } ext_state_e;

  typedef struct {
    ext_state_e state;
    int owner;
    logic [NumHosts-1:0] share;
    logic [NumHosts-1:0] held;
  } ext_t;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  logic [63:0] rng;

  // Pool map ports
  logic ready;
  logic perm_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] perm_wr_addr;
  logic [HF_PERM_WORD_W-1:0] perm_wr_mask;
  logic [NumHosts-1:0][HF_PERM_WORD_W-1:0] perm_wr_data;
  logic revoke_valid;
  logic [HF_EXT_W-1:0] revoke_ext;
  logic cmd_valid;
  hf_ext_cmd_t cmd;
  logic [HF_PERIOD_W-1:0] release_timeout;
  hf_ext_status_t status;
  logic event_valid;
  hf_event_t event_rec;
  logic snap_start;
  logic [NumHosts-1:0] snap_hosts;
  logic snap_empty;
  logic [NumHosts-1:0] snap_holders;

  // Build without the extent manager
  logic static_ready;
  logic static_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] static_wr_addr;
  logic [HF_PERM_WORD_W-1:0] static_wr_mask;
  logic [NumHosts-1:0][HF_PERM_WORD_W-1:0] static_wr_data;
  logic static_revoke_valid;
  logic [HF_EXT_W-1:0] static_revoke_ext;
  hf_ext_status_t static_status;
  logic static_event_valid;
  hf_event_t static_event;
  logic static_snap_start;
  logic [NumHosts-1:0] static_snap_hosts;

  // Tracker entries as the testbench drives them
  logic [Entries-1:0] live_q;
  logic [Entries-1:0] done_q;
  int entry_host[Entries];
  logic [Entries-1:0] take;
  logic [Entries-1:0] free;
  logic [Entries-1:0] done_hit;
  logic [Entries-1:0] stuck;
  logic [Entries-1:0] free_now;
  logic [HostW-1:0][Entries-1:0] owner_planes;
  logic [NumSubch-1:0][1:0] done_valid;
  logic [NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry;
  int traffic_pct;

  // Reference state
  ext_t table_model[HF_EXTENTS];
  logic [1:0] copy_model[NumHosts][HF_EXTENTS];
  logic [Entries-1:0] snap_model;
  logic [Entries-1:0] prev_snap;
  logic [NumHosts-1:0] end_holders;
  bit status_busy_q;
  bit snap_active;
  int writes_seen;
  int revokes_seen;
  int snaps_seen;
  logic [NumHosts-1:0] snap_hosts_seen;
  hf_event_t events[$];
  int static_writes;

  // Counters for the summary
  int count_ok;
  int count_err;
  int count_busy;
  int count_done;
  int count_timeout;
  int count_retry;

  hf_pool_map #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ready_o          (ready),
      .perm_wr_valid_o  (perm_wr_valid),
      .perm_wr_addr_o   (perm_wr_addr),
      .perm_wr_mask_o   (perm_wr_mask),
      .perm_wr_data_o   (perm_wr_data),
      .revoke_valid_o   (revoke_valid),
      .revoke_ext_o     (revoke_ext),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .release_timeout_i(release_timeout),
      .status_o         (status),
      .event_valid_o    (event_valid),
      .event_o          (event_rec),
      .snap_start_o     (snap_start),
      .snap_hosts_o     (snap_hosts),
      .snap_empty_i     (snap_empty),
      .snap_holders_i   (snap_holders)
  );

  hf_trk_snap #(
      .Cfg(Cfg)
  ) u_snap (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .entry_live_i  (live_q | take),
      .entry_new_i   (take),
      .entry_free_i  (free),
      .entry_owner_i (owner_planes),
      .done_valid_i  (done_valid),
      .done_entry_i  (done_entry),
      .snap_start_i  (snap_start),
      .snap_hosts_i  (snap_hosts),
      .snap_empty_o  (snap_empty),
      .snap_holders_o(snap_holders)
  );

  hf_pool_map #(
      .Cfg(CfgStatic)
  ) u_static (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ready_o          (static_ready),
      .perm_wr_valid_o  (static_wr_valid),
      .perm_wr_addr_o   (static_wr_addr),
      .perm_wr_mask_o   (static_wr_mask),
      .perm_wr_data_o   (static_wr_data),
      .revoke_valid_o   (static_revoke_valid),
      .revoke_ext_o     (static_revoke_ext),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .release_timeout_i(release_timeout),
      .status_o         (static_status),
      .event_valid_o    (static_event_valid),
      .event_o          (static_event),
      .snap_start_o     (static_snap_start),
      .snap_hosts_o     (static_snap_hosts),
      .snap_empty_i     (1'b1),
      .snap_holders_i   ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [63:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int below(int bound);
    return int'(next_rand() % 64'(bound));
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 25) $display("pool_map: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Permission each host should hold for an extent
  function automatic logic [1:0] expected_perm(int host, int ext);
    ext_t entry = table_model[ext];
    if (entry.state == ExtOwned && entry.owner == host) return HF_PERM_RW;
    if (entry.state == ExtShared && entry.share[host]) return HF_PERM_RO;
    return HF_PERM_NONE;
  endfunction

  function automatic logic [NumHosts-1:0] permitted_hosts(int ext);
    logic [NumHosts-1:0] hosts = '0;
    for (int h = 0; h < NumHosts; h++) hosts[h] = expected_perm(h, ext) != HF_PERM_NONE;
    return hosts;
  endfunction

  function automatic logic [NumHosts-1:0] hosts_of(logic [Entries-1:0] set);
    logic [NumHosts-1:0] hosts = '0;
    for (int e = 0; e < Entries; e++) if (set[e]) hosts[entry_host[e]] = 1'b1;
    return hosts;
  endfunction

  // Draw this cycle's entry traffic
  function automatic void draw_entries();
    take = '0;
    free = '0;
    done_hit = '0;
    done_valid = '0;
    done_entry = '0;
    for (int i = 0; i < 4; i++) begin
      if (below(100) < traffic_pct) begin
        int e = below(Entries);
        if (!live_q[e] && !take[e]) begin
          take[e] = 1'b1;
          entry_host[e] = below(NumHosts);
        end
      end
    end
    for (int s = 0; s < NumSubch; s++) begin
      for (int k = 0; k < 2; k++) begin
        int e = below(Entries);
        if (below(100) < traffic_pct && live_q[e] && !done_q[e] && !done_hit[e] && !stuck[e]) begin
          done_hit[e] = 1'b1;
          done_valid[s][k] = 1'b1;
          done_entry[s][k] = HF_ENTRY_W'(e);
        end
      end
    end
    for (int i = 0; i < 3; i++) begin
      int e = below(Entries);
      if (below(100) < traffic_pct && live_q[e] && !stuck[e] && !done_hit[e]) free[e] = 1'b1;
    end
    free = free | (free_now & live_q & ~take & ~done_hit);
    free_now = free_now & live_q & ~free;
    for (int e = 0; e < Entries; e++) begin
      for (int k = 0; k < HostW; k++) owner_planes[k][e] = entry_host[e][k];
    end
  endfunction

  // Compare the outputs of this cycle with the model
  function automatic void observe();
    if (perm_wr_valid && ready) writes_seen++;
    if (perm_wr_valid) begin
      for (int i = 0; i < HF_PERM_PER_WORD; i++) begin
        if (perm_wr_mask[2*i+:2] != 2'b00) begin
          check(perm_wr_mask[2*i+:2] == 2'b11, "partial slot mask");
          for (int h = 0; h < NumHosts; h++) begin
            copy_model[h][int'(perm_wr_addr)*HF_PERM_PER_WORD+i] = perm_wr_data[h][2*i+:2];
          end
        end
      end
    end
    if (revoke_valid) begin
      revokes_seen++;
      check(
          perm_wr_valid && perm_wr_addr == revoke_ext[HF_EXT_W-1:4] &&
                perm_wr_mask == HF_PERM_WORD_W'(2'b11) << (2 * revoke_ext[3:0]),
          "revoke without the copy write in the same cycle");
      for (int h = 0; h < NumHosts; h++) begin
        check(perm_wr_data[h] == '0, $sformatf("revoke grants host %0d", h));
      end
    end
    if (snap_start) begin
      snaps_seen++;
      snap_hosts_seen = snap_hosts;
    end
    if (event_valid) events.push_back(event_rec);
    if (snap_active) begin
      check(snap_empty == (snap_model == '0), "snapshot flag differs from the model");
    end

    // Note the holders when a release ends
    if (status_busy_q && !status.busy && status.timeout) end_holders = hosts_of(prev_snap);
    status_busy_q = status.busy;

    // The build without the manager stays silent after its load
    if (static_wr_valid) static_writes++;
    check(static_status == '0 && !static_event_valid && !static_revoke_valid && !static_snap_start,
          "static build reacted to a command");
  endfunction

  // Drive one edge and observe the cycle after it
  task automatic step();
    draw_entries();
    if (snap_start) begin
      snap_active = 1'b1;
      snap_model  = (live_q | take) & ~done_q;
      for (int e = 0; e < Entries; e++) begin
        if (!snap_hosts[entry_host[e]]) snap_model[e] = 1'b0;
      end
    end
    @(negedge clk);
    cycle++;
    prev_snap = snap_model;
    live_q = (live_q | take) & ~free;
    done_q = (done_q | done_hit) & ~free & ~take;
    snap_model = snap_model & ~done_hit & ~free;
    observe();
  endtask

  // Issue one command and wait for it to finish; returns the final status
  task automatic run_command(hf_ext_op_e op, int ext, int owner, logic [NumHosts-1:0] share,
                             output hf_ext_status_t result);
    int waited = 0;
    cmd = '0;
    cmd.op = op;
    cmd.ext = HF_EXT_W'(ext);
    cmd.owner = HF_HOST_W'(owner);
    cmd.share = HF_MAX_HOSTS'(share);
    cmd_valid = 1'b1;
    step();
    cmd_valid = 1'b0;
    check(status.busy, "command not taken");
    while (status.busy && waited < CommandLimit) begin
      step();
      waited++;
    end
    check(!status.busy, $sformatf("command on extent %0d still busy", ext));
    result = status;
    step();
    step();
  endtask

  // Expected outcome of a command from the table model
  function automatic bit allowed(hf_ext_op_e op, int ext, logic [NumHosts-1:0] share);
    case (op)
      HF_EXT_ADD: return table_model[ext].state == ExtFree;
      HF_EXT_SHARE: return table_model[ext].state == ExtFree && share != '0;
      HF_EXT_RELEASE: return table_model[ext].state != ExtFree;
      default: return 1'b0;
    endcase
  endfunction

  // Run a command and compare every visible effect with the model
  task automatic command(hf_ext_op_e op, int ext, int owner, logic [NumHosts-1:0] share);
    hf_ext_status_t result;
    bit ok = allowed(op, ext, share);
    bit retry = table_model[ext].state == ExtReleasing;
    logic [NumHosts-1:0] before_hosts = retry ? table_model[ext].held : permitted_hosts(ext);
    int writes_before = writes_seen;
    int revokes_before = revokes_seen;
    int snaps_before = snaps_seen;
    hf_event_t got;
    logic [NumHosts-1:0] expect_holders;
    events.delete();
    snap_active = 1'b0;
    run_command(op, ext, owner, share, result);
    check(result.done, "done not set");

    // Refused by the table state
    if (!ok) begin
      count_err++;
      check(result.error && !result.timeout, $sformatf(
            "op %0d on extent %0d in state %0d not refused", op, ext, table_model[ext].state));
      check(
          writes_seen == writes_before && revokes_seen == revokes_before &&
                snaps_seen == snaps_before,
          "refused command changed a copy");
      check(
          events.size() == 1 && events[0].kind == HF_EV_EXT_ERR &&
                events[0].info[HF_EXT_W-1:0] == HF_EXT_W'(ext),
          "refusal event missing");
      return;
    end
    check(!result.error, $sformatf("op %0d on extent %0d refused", op, ext));

    // Add and share grant at once
    if (op != HF_EXT_RELEASE) begin
      count_ok++;
      table_model[ext].state = (op == HF_EXT_ADD) ? ExtOwned : ExtShared;
      table_model[ext].owner = owner;
      table_model[ext].share = (op == HF_EXT_ADD) ? '0 : share;
      table_model[ext].held  = '0;
      check(writes_seen == writes_before + 1 && revokes_seen == revokes_before,
            "add wrote the copies other than once");
      check(events.size() == 0, "add raised an event");
    end else begin
      // Release revokes, snapshots the permitted hosts and drains or times out. A retry
      // snapshots the hosts that held the extent when it was first released.
      table_model[ext].held = before_hosts;
      check(
          writes_seen == writes_before + 1 && revokes_seen == revokes_before + 1 &&
                snaps_seen == snaps_before + 1,
          "release did not revoke and snapshot once");
      check(snap_hosts_seen == before_hosts, $sformatf(
            "snapshot hosts %b, want %b", snap_hosts_seen, before_hosts));
      check(events.size() == 1, $sformatf("release raised %0d events", events.size()));
      got = (events.size() > 0) ? events[0] : '0;
      if (result.timeout) begin
        count_timeout++;
        expect_holders = end_holders;
        check(expect_holders != '0, "timeout with the snapshot drained");
        check(
            result.holders[NumHosts-1:0] == expect_holders && got.kind == HF_EV_EXT_TIMEOUT &&
                  got.hosts[NumHosts-1:0] == expect_holders,
            $sformatf(
            "timeout holders %b event %0d hosts %b, want %b",
            result.holders,
            got.kind,
            got.hosts,
            expect_holders
            ));
        table_model[ext].state = ExtReleasing;
      end else begin
        count_done++;
        if (retry) count_retry++;
        check(snap_model == '0, "release finished with entries left");
        check(
            got.kind == HF_EV_EXT_DONE && got.hosts[NumHosts-1:0] == before_hosts &&
                  got.info[HF_EXT_W-1:0] == HF_EXT_W'(ext) && got.subch == HF_SUBCH_W'(ext / Slots),
            "release completion event");
        table_model[ext].state = ExtFree;
      end
    end

    // Every copy holds the model's permission
    for (int h = 0; h < NumHosts; h++) begin
      check(
          copy_model[h][ext] == expected_perm(h, ext), $sformatf(
          "extent %0d host %0d copy %b, want %b", ext, h, copy_model[h][ext], expected_perm(h, ext)
          ));
    end
  endtask

  // Reset both builds and check the static load
  task automatic reset_and_load();
    int waited = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    live_q = '0;
    done_q = '0;
    stuck = '0;
    free_now = '0;
    take = '0;
    free = '0;
    done_hit = '0;
    done_valid = '0;
    snap_active = 1'b0;
    snap_model = '0;
    static_writes = 0;
    for (int e = 0; e < HF_EXTENTS; e++) begin
      int group = (e % Slots) / 128;
      table_model[e] = '{state: ExtOwned, owner: group, share: '0, held: '0};
      for (int h = 0; h < NumHosts; h++) copy_model[h][e] = 2'bxx;
    end
    status_busy_q = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    observe();

    // A command during the load is refused
    cmd.op = HF_EXT_RELEASE;
    cmd.ext = HF_EXT_W'(below(HF_EXTENTS));
    cmd_valid = 1'b1;
    events.delete();
    step();
    cmd_valid = 1'b0;
    check(!ready && status.error && !status.busy, "command during the load not refused");
    while (!ready && waited < 1000) begin
      step();
      waited++;
    end
    check(ready && static_ready, "load did not finish");
    check(!static_wr_valid, "static build wrote a copy after its load");
    check(events.size() == 1 && events[0].kind == HF_EV_EXT_ERR, "load refusal event missing");
    check(static_writes == 1 << HF_PERM_ADDR_W, $sformatf(
          "static build wrote %0d words", static_writes));
    for (int e = 0; e < HF_EXTENTS; e++) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (copy_model[h][e] !== expected_perm(h, e)) begin
          check(1'b0, $sformatf("load: extent %0d host %0d copy %b", e, h, copy_model[h][e]));
        end
      end
    end
    check(1'b1, "load");
    $display("pool_map: load finished at cycle %0d", cycle);
  endtask

  // Directed commands with the snapshot in every state
  task automatic directed();
    hf_ext_status_t result;
    int ext_a = 3 * Slots + 2 * 128 + 5;
    int ext_b = 6 * Slots + 7 * 128 + 9;
    int held;
    $display("pool_map: directed commands at cycle %0d", cycle);
    traffic_pct = 0;

    // State errors leave everything as it was
    command(HF_EXT_ADD, ext_a, 1, '0);
    command(HF_EXT_SHARE, ext_a, 0, 8'h06);
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    command(HF_EXT_SHARE, ext_a, 0, '0);
    command(HF_EXT_ADD, ext_a, 6, '0);
    command(HF_EXT_ADD, ext_a, 4, '0);

    // Release with live entries of the owner and of an unrelated host
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    command(HF_EXT_SHARE, ext_a, 0, 8'b1010_0001);
    for (int e = 0; e < 40; e++) begin
      entry_host[e] = e % 4 == 0 ? 0 : e % 4 == 1 ? 5 : e % 4 == 2 ? 7 : 2;
      live_q[e] = 1'b1;
    end
    traffic_pct = 60;
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    traffic_pct = 0;

    // A host holding its entries makes the release time out
    release_timeout = 300;
    command(HF_EXT_ADD, ext_a, 4, '0);
    held = 0;
    for (int e = 100; e < Entries && held < 3; e++) begin
      if (!live_q[e]) begin
        live_q[e] = 1'b1;
        done_q[e] = 1'b0;
        stuck[e] = 1'b1;
        entry_host[e] = 4;
        held++;
      end
    end
    traffic_pct = 40;
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    check(status.timeout && status.holders == 8'b0001_0000, "timeout status");
    command(HF_EXT_ADD, ext_a, 1, '0);
    command(HF_EXT_SHARE, ext_a, 0, 8'h03);

    // A retry while the holder stays stuck times out again, one after it lets go completes
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    check(status.timeout && status.holders == 8'b0001_0000, "retry timeout status");
    check(table_model[ext_a].state == ExtReleasing, "retry with a stuck holder drained");
    free_now = stuck;
    stuck = '0;
    command(HF_EXT_RELEASE, ext_a, 0, '0);
    check(!status.timeout && table_model[ext_a].state == ExtFree, "retry after the holder let go");
    command(HF_EXT_ADD, ext_a, 1, '0);
    command(HF_EXT_RELEASE, ext_a, 0, '0);

    // A command while a release drains is refused and the release goes on
    release_timeout = 2000;
    events.delete();
    cmd = '0;
    cmd.op = HF_EXT_RELEASE;
    cmd.ext = HF_EXT_W'(ext_b);
    cmd_valid = 1'b1;
    step();
    cmd_valid = 1'b0;
    repeat (20) step();
    check(status.busy, "release with held entries not busy");
    cmd.op = HF_EXT_ADD;
    cmd.ext = HF_EXT_W'(ext_a);
    cmd_valid = 1'b1;
    step();
    cmd_valid = 1'b0;
    step();
    check(status.busy && status.error, "command while busy not refused");
    check(events.size() == 1 && events[0].kind == HF_EV_EXT_ERR, "busy refusal event");
    count_busy++;

    // Let the holder finish and the release complete
    stuck = '0;
    while (status.busy && cycle < 100000) step();
    check(status.done && !status.timeout && status.error, "release after refusal");
    check(events.size() == 2 && events[1].kind == HF_EV_EXT_DONE, "release done event");
    table_model[ext_b].state = ExtFree;
    for (int h = 0; h < NumHosts; h++) begin
      check(copy_model[h][ext_b] == HF_PERM_NONE, "released extent still granted");
    end
    command(HF_EXT_ADD, ext_b, 2, '0);
  endtask

  // Random commands over a small pool of extents under entry traffic
  task automatic random_commands();
    int pool[PoolExtents];
    $display("pool_map: %0d random commands at cycle %0d", RandomCommands, cycle);
    for (int i = 0; i < PoolExtents; i++) pool[i] = below(NumSubch) * Slots + below(Slots);
    for (int n = 0; n < RandomCommands; n++) begin
      int index = below(PoolExtents);
      int ext = pool[index];
      hf_ext_op_e op = hf_ext_op_e'(below(3));
      logic [NumHosts-1:0] share = NumHosts'(next_rand());
      if (below(10) == 0) share = '0;

      // Mostly pick a command the state allows, and retire half the closed extents
      if (table_model[ext].state == ExtReleasing && below(2) != 0) begin
        pool[index] = below(NumSubch) * Slots + below(Slots);
        ext = pool[index];
      end
      if (below(5) != 0) begin
        if (table_model[ext].state == ExtFree) op = below(2) == 0 ? HF_EXT_ADD : HF_EXT_SHARE;
        else op = HF_EXT_RELEASE;
      end
      traffic_pct = 20 + below(80);
      release_timeout = HF_PERIOD_W'(below(6) == 0 ? below(20) : 200 + below(400));
      stuck = '0;
      if (op == HF_EXT_RELEASE && below(6) == 0) begin
        for (int e = 0; e < Entries; e++) begin
          if (live_q[e] && below(8) == 0) stuck[e] = 1'b1;
        end
      end
      command(op, ext, below(NumHosts), share);
      if (n % 100 == 99) $display("pool_map: %0d commands done at cycle %0d", n + 1, cycle);
    end
  endtask

  initial begin
    rng = 64'h5eed_0f_e47e_4a11;
    passed = 0;
    failed = 0;
    cycle = 0;
    count_ok = 0;
    count_err = 0;
    count_busy = 0;
    count_done = 0;
    count_timeout = 0;
    count_retry = 0;
    writes_seen = 0;
    revokes_seen = 0;
    snaps_seen = 0;
    traffic_pct = 0;
    release_timeout = 1000;
    for (int e = 0; e < Entries; e++) entry_host[e] = 0;
    owner_planes = '0;
    free_now = '0;
    $display("pool_map: start");
    reset_and_load();
    directed();

    // Reset in the middle, then random commands
    traffic_pct = 50;
    repeat (30) step();
    $display("pool_map: reset at cycle %0d", cycle);
    reset_and_load();
    random_commands();

    $display("pool_map: %0d grants, %0d state refusals, %0d busy refusals", count_ok, count_err,
             count_busy);
    $display("pool_map: %0d releases drained, %0d of them retries, %0d timed out", count_done,
             count_retry, count_timeout);
    check(
        count_ok > 50 && count_err > 50 && count_done > 30 && count_timeout > 10 && count_retry > 5,
        "command mix too thin");
    $display("pool_map: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pool_map failed");
    $finish;
  end

endmodule
