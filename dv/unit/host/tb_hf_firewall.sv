// Firewall and pool map unit test

module tb_hf_firewall;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam hf_cfg_t CfgSmall = '{
      NumHosts: 2,
      NumSubch: 2,
      IngressDepth: 16,
      RspCreditMax: 32,
      ErrRspDepth: 4,
      TrkEntries: 1024,
      TrkBanks: 8,
      TrkReserved: 32,
      TrkHostMax: 256,
      HostQDepth: 8,
      RdCtx: 128,
      WrCtx: 64,
      RdCtxHostCap: 32,
      WrCtxHostCap: 16,
      RdCtxRsv: 8,
      WrCtxRsv: 8,
      PendingDepth: 4,
      CplDepth: 16,
      TimeoutPrescale: 256,
      TimeoutTicks: 255,
      EventDepth: 64,
      PoisonDepth: 256,
      SpareInFlight: 8,
      ScrubEn: 1'b0,
      SparingEn: 1'b0,
      ExtentMgrEn: 1'b0,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam int unsigned HostId = 2;
  localparam int unsigned Requests = 12000;
  localparam int unsigned CycleLimit = 200000;
  localparam int unsigned HotExtents = 24;
  localparam int Reserved = int'(Cfg.TrkReserved);
  localparam int HostMax = int'(Cfg.TrkHostMax);
  localparam int FillCycles = 2000;
  localparam int unsigned GateSubch = 3;
  localparam int unsigned GateSlot = HostId * 128 + 64;

  typedef struct {
    hf_pipe_t req;
    bit       stale;
  } sent_t;

  logic clk;
  logic rst_n;

  // Pool map outputs
  logic map_ready;
  logic map_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] map_wr_addr;
  logic [HF_PERM_WORD_W-1:0] map_wr_mask;
  logic [Cfg.NumHosts-1:0][HF_PERM_WORD_W-1:0] map_wr_data;
  logic map_revoke_valid;
  logic [HF_EXT_W-1:0] map_revoke_ext;
  logic map_snap_start;
  logic [Cfg.NumHosts-1:0] map_snap_hosts;
  hf_ext_status_t map_status;
  logic map_event_valid;
  hf_event_t map_event;
  hf_ext_status_t small_status;
  logic small_event_valid;
  hf_event_t small_event;
  logic small_ready;
  logic small_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] small_wr_addr;
  logic [HF_PERM_WORD_W-1:0] small_wr_mask;
  logic [CfgSmall.NumHosts-1:0][HF_PERM_WORD_W-1:0] small_wr_data;
  logic small_revoke_valid;
  logic [HF_EXT_W-1:0] small_revoke_ext;
  logic small_snap_start;
  logic [CfgSmall.NumHosts-1:0] small_snap_hosts;

  // Firewall ports
  logic in_valid;
  hf_pipe_t in_req;
  logic in_ready;
  logic flush;
  logic busy;
  logic perm_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] perm_wr_addr;
  logic [HF_PERM_WORD_W-1:0] perm_wr_data;
  logic [HF_PERM_WORD_W-1:0] perm_wr_mask;
  logic revoke_valid;
  logic [HF_EXT_W-1:0] revoke_ext;
  logic tb_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] tb_wr_addr;
  logic [HF_PERM_WORD_W-1:0] tb_wr_data;
  logic [HF_PERM_WORD_W-1:0] tb_wr_mask;
  logic [HF_TAG_W-1:0] chk_tag;
  logic [HF_GEN_W-1:0] chk_gen;
  logic chk_busy;
  logic rsp_back;
  logic rsp_open;
  logic offer_valid;
  logic [HF_ENTRY_W-1:0] offer_entry;
  logic take;
  logic [HF_DATA_W-1:0] take_data;
  logic [HF_MASK_W-1:0] take_mask;
  logic bind_valid;
  logic [HF_TAG_W-1:0] bind_tag;
  logic [HF_GEN_W-1:0] bind_gen;
  logic [HF_ENTRY_W-1:0] bind_entry;
  logic [Cfg.NumSubch-1:0] q_ready;
  logic q_push;
  logic [HF_SUBCH_W-1:0] q_subch;
  hf_desc_t q_desc;
  logic err_valid;
  hf_err_rsp_t err;
  logic err_ready;
  logic violation;
  hf_viol_t viol;

  int passed;
  int failed;
  int cycle;
  int sent_count;
  int allocs;
  int decode_errs;
  int perm_errs;
  int stale_drops;
  int queue_stalls;
  int offer_stalls;
  int revoke_hits;
  int ro_write_errs;
  int ro_reads;
  bit in_fired;
  int map_writes;
  int small_writes;
  logic [63:0] rng;

  // Requests of the host whose response has not come back, by the
  // testbench's own count
  int waiting;
  int waiting_max;
  bit open_prev;
  int open_takes;
  int closed_takes;
  int reserve_waits;
  int open_cycles;
  int backs;

  // Directed gate state
  bit gate_feed;
  bit gate_primed;
  int gate_after;
  int gate_peak;
  int gate_takes;
  int gate_last_take;

  sent_t inflight[$];
  logic [HF_GEN_W-1:0] tag_gen[HF_TAGS];
  logic tag_busy[HF_TAGS];
  logic tag_used[HF_TAGS];
  int revoked_at[HF_EXTENTS];
  logic [1:0] perm_model[HF_EXTENTS];
  logic [HF_EXT_W-1:0] hot[HotExtents];

  hf_pool_map #(
      .Cfg(Cfg)
  ) u_map (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ready_o          (map_ready),
      .perm_wr_valid_o  (map_wr_valid),
      .perm_wr_addr_o   (map_wr_addr),
      .perm_wr_mask_o   (map_wr_mask),
      .perm_wr_data_o   (map_wr_data),
      .revoke_valid_o   (map_revoke_valid),
      .revoke_ext_o     (map_revoke_ext),
      .cmd_valid_i      (1'b0),
      .cmd_i            ('0),
      .release_timeout_i('0),
      .status_o         (map_status),
      .event_valid_o    (map_event_valid),
      .event_o          (map_event),
      .snap_start_o     (map_snap_start),
      .snap_hosts_o     (map_snap_hosts),
      .snap_empty_i     (1'b1),
      .snap_holders_i   ('0)
  );

  hf_pool_map #(
      .Cfg(CfgSmall)
  ) u_map_small (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ready_o          (small_ready),
      .perm_wr_valid_o  (small_wr_valid),
      .perm_wr_addr_o   (small_wr_addr),
      .perm_wr_mask_o   (small_wr_mask),
      .perm_wr_data_o   (small_wr_data),
      .revoke_valid_o   (small_revoke_valid),
      .revoke_ext_o     (small_revoke_ext),
      .cmd_valid_i      (1'b0),
      .cmd_i            ('0),
      .release_timeout_i('0),
      .status_o         (small_status),
      .event_valid_o    (small_event_valid),
      .event_o          (small_event),
      .snap_start_o     (small_snap_start),
      .snap_hosts_o     (small_snap_hosts),
      .snap_empty_i     (1'b1),
      .snap_holders_i   ('0)
  );

  // The pool map loads the copy, then the testbench revokes through it
  assign perm_wr_valid = map_wr_valid || tb_wr_valid;
  assign perm_wr_addr  = map_wr_valid ? map_wr_addr : tb_wr_addr;
  assign perm_wr_data  = map_wr_valid ? map_wr_data[HostId] : tb_wr_data;
  assign perm_wr_mask  = map_wr_valid ? map_wr_mask : tb_wr_mask;

  hf_firewall #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .host_id_i        (HF_HOST_W'(HostId)),
      .in_valid_i       (in_valid),
      .in_i             (in_req),
      .in_ready_o       (in_ready),
      .flush_i          (flush),
      .busy_o           (busy),
      .perm_wr_valid_i  (perm_wr_valid),
      .perm_wr_addr_i   (perm_wr_addr),
      .perm_wr_data_i   (perm_wr_data),
      .perm_wr_mask_i   (perm_wr_mask),
      .revoke_valid_i   (revoke_valid),
      .revoke_ext_i     (revoke_ext),
      .chk_tag_o        (chk_tag),
      .chk_gen_i        (chk_gen),
      .chk_busy_i       (chk_busy),
      .rsp_back_i       (rsp_back),
      .rsp_open_i       (rsp_open),
      .trk_offer_valid_i(offer_valid),
      .trk_offer_entry_i(offer_entry),
      .trk_take_o       (take),
      .trk_take_data_o  (take_data),
      .trk_take_mask_o  (take_mask),
      .bind_valid_o     (bind_valid),
      .bind_tag_o       (bind_tag),
      .bind_gen_o       (bind_gen),
      .bind_entry_o     (bind_entry),
      .q_ready_i        (q_ready),
      .q_push_o         (q_push),
      .q_subch_o        (q_subch),
      .q_desc_o         (q_desc),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .err_ready_i      (err_ready),
      .viol_valid_o     (violation),
      .viol_o           (viol)
  );

  // Answer the tag lookup from the testbench table
  assign chk_busy = tag_busy[chk_tag];
  assign chk_gen  = tag_gen[chk_tag];

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Draw from a fixed-seed xorshift generator
  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("firewall: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Static partition: slot s belongs to host s / 128 on every subchannel
  function automatic logic [1:0] static_perm(int unsigned host, int unsigned num_hosts,
                                             int unsigned num_subch, int unsigned ext);
    int unsigned subch;
    int unsigned slot;
    subch = ext / 1024;
    slot  = ext % 1024;
    if (subch < num_subch && slot / 128 == host && host < num_hosts) return HF_PERM_RW;
    return HF_PERM_NONE;
  endfunction

  function automatic int unsigned ext_of(hf_pipe_t req);
    return int'(req.subch) * 1024 + int'(req.line[31:22]);
  endfunction

  // Check one word of the reset sweep for every host of a build
  task automatic check_sweep_word(int unsigned num_hosts, int unsigned num_subch,
                                  logic [HF_PERM_ADDR_W-1:0] addr, logic [HF_PERM_WORD_W-1:0] mask,
                                  logic [HF_PERM_WORD_W-1:0] data[], input string name);
    check(mask == '1, $sformatf("%s sweep mask %h", name, mask));
    for (int h = 0; h < num_hosts; h++) begin
      logic [HF_PERM_WORD_W-1:0] want;
      for (int i = 0; i < HF_PERM_PER_WORD; i++) begin
        want[2*i+:2] = static_perm(h, num_hosts, num_subch, int'(addr) * 16 + i);
      end
      check(data[h] == want, $sformatf(
            "%s sweep word %0d host %0d: %h, want %h", name, addr, h, data[h], want));
    end
  endtask

  // Watch both pool maps while they sweep
  always @(negedge clk) begin
    if (rst_n) begin
      check(!map_revoke_valid && !map_snap_start && !small_revoke_valid && !small_snap_start,
            "pool map started a release");
      check(map_status == '0 && !map_event_valid && small_status == '0 && !small_event_valid,
            "pool map reported a command");
      if (map_wr_valid) begin
        logic [HF_PERM_WORD_W-1:0] words[];
        words = new[Cfg.NumHosts];
        for (int h = 0; h < Cfg.NumHosts; h++) words[h] = map_wr_data[h];
        check(int'(map_wr_addr) == map_writes, "sweep out of order");
        check(!map_ready, "ready during the sweep");
        check_sweep_word(Cfg.NumHosts, Cfg.NumSubch, map_wr_addr, map_wr_mask, words, "default");
        map_writes++;
      end
      if (small_wr_valid) begin
        logic [HF_PERM_WORD_W-1:0] words[];
        words = new[CfgSmall.NumHosts];
        for (int h = 0; h < CfgSmall.NumHosts; h++) words[h] = small_wr_data[h];
        check(int'(small_wr_addr) == small_writes, "small sweep out of order");
        check_sweep_word(CfgSmall.NumHosts, CfgSmall.NumSubch, small_wr_addr, small_wr_mask, words,
                         "small");
        small_writes++;
      end
    end
  end

  // Count the host's waiting requests from the takes seen and the responses
  // given back, and
  // check every take just before its edge. The open flag of one cycle
  // governs the takes of the next, so a take that leaves the host above its
  // reserved entries needs the flag of the cycle before.
  always begin
    // Sample once the stimulus of the cycle has settled
    @(negedge clk);
    #4;
    if (!rst_n) begin
      waiting   = 0;
      open_prev = 1'b0;
    end else begin
      check(!rsp_back || waiting > 0, "testbench gave back a response the host does not wait for");
      if (take) begin
        check(waiting + 1 - int'(rsp_back) <= Reserved || open_prev, $sformatf(
              "closed host took an entry to hold %0d of %0d reserved",
              waiting + 1 - int'(rsp_back),
              Reserved
              ));
        check(waiting < HostMax, $sformatf("take with %0d requests waiting", waiting));
        if (waiting + 1 - int'(rsp_back) > Reserved) open_takes++;
        if (!open_prev) closed_takes++;
      end
      if (!open_prev && waiting >= Reserved && offer_valid) reserve_waits++;
      if (rsp_open) open_cycles++;
      if (rsp_back) backs++;
      waiting = waiting + int'(take) - int'(rsp_back);
      if (waiting > waiting_max) waiting_max = waiting;
      open_prev = rsp_open;
    end
  end

  // Build a request to one of the hot extents or anywhere
  function automatic hf_pipe_t draw_request(output bit stale);
    hf_pipe_t req;
    int unsigned ext;
    int unsigned tag;
    req = '0;
    req.opcode = hf_opcode_e'(next_rand() % 3);
    do tag = next_rand() % HF_TAGS; while (tag_used[tag]);
    tag_used[tag] = 1'b1;
    req.tag = HF_TAG_W'(tag);
    req.gen = tag_gen[tag];
    req.addr = {next_rand(), next_rand()};
    req.mask = {next_rand(), next_rand()};
    req.poison = next_rand() % 8 == 0;
    for (int i = 0; i < HF_DATA_W / 32; i++) req.data[32*i+:32] = next_rand();
    if (next_rand() % 4 != 0) begin
      ext = hot[next_rand()%HotExtents];
    end else begin
      ext = next_rand() % HF_EXTENTS;
    end
    req.subch = HF_SUBCH_W'(ext / 1024);
    req.line = {10'(ext % 1024), 22'(next_rand())};
    req.dec_err = next_rand() % 10 == 0;
    stale = next_rand() % 8 == 0;
    tag_busy[tag] = !stale || next_rand() % 2 == 0;
    if (stale && tag_busy[tag]) tag_gen[tag] = tag_gen[tag] + 1'b1;
    if (!stale) tag_busy[tag] = 1'b1;
    return req;
  endfunction

  // Write one permission without a revoke pulse
  task automatic set_perm(int unsigned ext, logic [1:0] perm);
    tb_wr_valid = 1'b1;
    tb_wr_addr = HF_PERM_ADDR_W'(ext / 16);
    tb_wr_mask = HF_PERM_WORD_W'(2'b11) << (2 * (ext % 16));
    tb_wr_data = HF_PERM_WORD_W'(perm) << (2 * (ext % 16));
    perm_model[ext] = perm;
  endtask

  // Revoke one extent through the copy, as a release does
  task automatic start_revoke(int unsigned ext);
    tb_wr_valid  = 1'b1;
    tb_wr_addr   = HF_PERM_ADDR_W'(ext / 16);
    tb_wr_mask   = HF_PERM_WORD_W'(2'b11) << (2 * (ext % 16));
    tb_wr_data   = '0;
    revoke_valid = 1'b1;
    revoke_ext   = HF_EXT_W'(ext);
    if (revoked_at[ext] < 0) revoked_at[ext] = cycle;
    perm_model[ext] = HF_PERM_NONE;
  endtask

  // Expected outcome of the oldest live request at this cycle
  task automatic check_outcome(bit alloc_seen);
    sent_t item;
    int unsigned ext;
    bit allowed;
    bit is_write;
    while (inflight.size() != 0 && inflight[0].stale) begin
      tag_used[inflight[0].req.tag] = 1'b0;
      void'(inflight.pop_front());
      stale_drops++;
    end
    check(inflight.size() != 0, "outcome without a live request");
    if (inflight.size() == 0) return;
    item = inflight.pop_front();
    ext = ext_of(item.req);
    is_write = item.req.opcode != HF_OP_RD;
    allowed = (is_write ? perm_model[ext] == HF_PERM_RW : perm_model[ext] != HF_PERM_NONE) &&
        !(revoked_at[ext] >= 0 && revoked_at[ext] <= cycle);
    tag_busy[item.req.tag] = 1'b0;
    tag_used[item.req.tag] = 1'b0;
    if (item.req.dec_err) begin
      check(!alloc_seen && err.status == HF_ST_DECODE_ERR && !violation, $sformatf(
            "tag %0d: decode miss not answered", item.req.tag));
      decode_errs++;
    end else if (!allowed) begin
      check(!alloc_seen && err.status == HF_ST_PERM_ERR && violation, $sformatf(
            "tag %0d ext %0d write %0d: missing permission not caught", item.req.tag, ext, is_write
            ));
      check(viol.write == is_write && viol.subch == item.req.subch && viol.line == item.req.line,
            $sformatf(
            "tag %0d: violation record write %0d subch %0d line %h",
            item.req.tag,
            viol.write,
            viol.subch,
            viol.line
            ));
      perm_errs++;
      if (is_write && perm_model[ext] == HF_PERM_RO && revoked_at[ext] < 0) ro_write_errs++;
      if (revoked_at[ext] >= 0) revoke_hits++;
    end else begin
      check(alloc_seen, $sformatf("tag %0d ext %0d: allowed request refused", item.req.tag, ext));
      allocs++;
      if (perm_model[ext] == HF_PERM_RO) ro_reads++;
    end
    if (alloc_seen) begin
      check(take_data == item.req.data && take_mask == item.req.mask, "write data mismatch");
      check(bind_tag == item.req.tag && bind_gen == item.req.gen && bind_entry == offer_entry,
            "bind mismatch");
      check(
          q_subch == item.req.subch && q_desc.line == item.req.line &&
            q_desc.opcode == item.req.opcode && q_desc.host == HF_HOST_W'(HostId) &&
            q_desc.tag == item.req.tag && q_desc.gen == item.req.gen &&
            q_desc.entry == offer_entry && q_desc.poison == item.req.poison,
          "descriptor mismatch");
      check(q_ready[q_subch] && offer_valid, "push without room");
    end else begin
      check(err.tag == item.req.tag && err.gen == item.req.gen, "error response tag mismatch");
    end
  endtask

  // Wait for the sweep after a reset
  task automatic reset_and_load();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_fired = 1'b0;
    rsp_back = 1'b0;
    inflight.delete();
    for (int t = 0; t < HF_TAGS; t++) begin
      tag_busy[t] = 1'b0;
      tag_used[t] = 1'b0;
    end
    for (int e = 0; e < HF_EXTENTS; e++) begin
      revoked_at[e] = -1;
      perm_model[e] = static_perm(HostId, Cfg.NumHosts, Cfg.NumSubch, e);
    end
    repeat (2) @(negedge clk);
    map_writes = 0;
    small_writes = 0;
    rst_n = 1'b1;
    while (!map_ready) begin
      @(negedge clk);
      cycle++;
    end
    check(map_writes == 512 && small_writes == 512, $sformatf(
          "sweep wrote %0d and %0d words", map_writes, small_writes));
    check(small_ready, "small pool map not ready");

    // Make every fourth hot extent read-only while nothing is in flight
    for (int i = 0; i < HotExtents; i += 4) begin
      @(negedge clk);
      cycle++;
      set_perm(hot[i], HF_PERM_RO);
    end
    @(negedge clk);
    cycle++;
    tb_wr_valid = 1'b0;
    $display("firewall: pool map loaded at cycle %0d", cycle);
  endtask

  // One cycle of random traffic
  task automatic random_cycle(int revoke_per_10k);
    bit stale;
    tb_wr_valid  = 1'b0;
    revoke_valid = 1'b0;
    if (in_fired) begin
      in_valid = 1'b0;
      in_fired = 1'b0;
    end
    if (!in_valid && sent_count < Requests && next_rand() % 4 != 0) begin
      in_req   = draw_request(stale);
      in_valid = 1'b1;
      inflight.push_back('{req: in_req, stale: stale});
    end
    // Offer as the tracker does, never to a host at its maximum
    offer_valid = next_rand() % 5 != 0;
    offer_entry = HF_ENTRY_W'(next_rand());
    for (int s = 0; s < Cfg.NumSubch; s++) q_ready[s] = next_rand() % 4 != 0;
    err_ready = next_rand() % 3 != 0;
    if (int'(next_rand() % 10000) < revoke_per_10k) begin
      if (inflight.size() != 0 && next_rand() % 2 == 0) begin
        start_revoke(ext_of(inflight[next_rand()%inflight.size()].req));
      end else begin
        start_revoke(hot[next_rand()%HotExtents]);
      end
    end

    // Open and close the host in runs, and give responses back slowly and
    // fast in turns so the count crosses the reserve both ways
    if (next_rand() % 16 == 0) rsp_open = !rsp_open;
    rsp_back = waiting > 0 && next_rand() % ((cycle / FillCycles) % 2 == 0 ? 32 : 3) == 0;
  endtask

  // Observe the edge about to happen
  task automatic observe();
    #1;
    if (take) check_outcome(1'b1);
    else if (err_valid && err_ready) check_outcome(1'b0);
    if (err_valid && !err_ready) check(!violation, "violation without handshake");
    if (!take && offer_valid == 1'b0 && u_dut.s2_valid_q && !err_valid && !u_dut.s2_stale_q)
      offer_stalls++;
    if (!take && offer_valid && u_dut.s2_valid_q && !err_valid && !u_dut.s2_stale_q &&
        !q_ready[u_dut.s2_q.subch])
      queue_stalls++;
    if (in_valid && in_ready) begin
      sent_count++;
      in_fired = 1'b1;
    end
  endtask

  // Directed revoke of a request held in each stage
  task automatic directed_revoke();
    bit stale;
    int unsigned own_ext;
    own_ext = 5 * 1024 + HostId * 128 + 17;
    $display("firewall: directed revokes at cycle %0d", cycle);

    // Hold one request in stage 2 and one in stage 1, revoke the second
    offer_valid = 1'b0;
    err_ready = 1'b1;
    q_ready = '1;
    for (int i = 0; i < 2; i++) begin
      @(negedge clk);
      cycle++;
      tb_wr_valid  = 1'b0;
      revoke_valid = 1'b0;
      do in_req = draw_request(stale); while (stale);
      in_req.dec_err = 1'b0;
      in_req.subch = HF_SUBCH_W'(own_ext / 1024);
      in_req.line[31:22] = 10'((own_ext % 1024) + i);
      in_valid = 1'b1;
      inflight.push_back('{req: in_req, stale: 1'b0});
      observe();
    end
    @(negedge clk);
    cycle++;
    in_valid = 1'b0;
    repeat (3) begin
      observe();
      @(negedge clk);
      cycle++;
    end
    check(u_dut.s1_valid_q && u_dut.s2_valid_q, "directed requests not held in both stages");
    start_revoke(own_ext + 1);
    observe();
    @(negedge clk);
    cycle++;
    tb_wr_valid  = 1'b0;
    revoke_valid = 1'b0;
    offer_valid  = 1'b1;
    repeat (4) begin
      observe();
      @(negedge clk);
      cycle++;
    end

    // Revoke a request in stage 2 while it waits for a queue slot
    q_ready = '0;
    do in_req = draw_request(stale); while (stale);
    in_req.dec_err = 1'b0;
    in_req.opcode = HF_OP_RD;
    in_req.subch = HF_SUBCH_W'(own_ext / 1024);
    in_req.line[31:22] = 10'((own_ext % 1024) + 2);
    in_valid = 1'b1;
    inflight.push_back('{req: in_req, stale: 1'b0});
    observe();
    @(negedge clk);
    cycle++;
    in_valid = 1'b0;
    repeat (4) begin
      observe();
      @(negedge clk);
      cycle++;
    end
    start_revoke(own_ext + 2);
    observe();
    @(negedge clk);
    cycle++;
    tb_wr_valid = 1'b0;
    revoke_valid = 1'b0;
    q_ready = '1;

    // Revoke in the cycle the permission word is read
    do in_req = draw_request(stale); while (stale);
    in_req.dec_err = 1'b0;
    in_req.subch = HF_SUBCH_W'(own_ext / 1024);
    in_req.line[31:22] = 10'((own_ext % 1024) + 3);
    in_valid = 1'b1;
    inflight.push_back('{req: in_req, stale: 1'b0});
    start_revoke(own_ext + 3);
    observe();
    @(negedge clk);
    cycle++;
    in_valid = 1'b0;
    tb_wr_valid = 1'b0;
    revoke_valid = 1'b0;
    repeat (6) begin
      observe();
      @(negedge clk);
      cycle++;
    end
    // Revoke in the cycle the held request would allocate
    q_ready = '0;
    do in_req = draw_request(stale); while (stale);
    in_req.dec_err = 1'b0;
    in_req.subch = HF_SUBCH_W'(own_ext / 1024);
    in_req.line[31:22] = 10'((own_ext % 1024) + 4);
    in_valid = 1'b1;
    inflight.push_back('{req: in_req, stale: 1'b0});
    observe();
    @(negedge clk);
    cycle++;
    in_valid = 1'b0;
    repeat (3) begin
      observe();
      @(negedge clk);
      cycle++;
    end
    q_ready = '1;
    start_revoke(own_ext + 4);
    observe();
    @(negedge clk);
    cycle++;
    tb_wr_valid  = 1'b0;
    revoke_valid = 1'b0;

    // Write a permission word without a revoke in the cycle it is read
    do in_req = draw_request(stale); while (stale);
    in_req.dec_err = 1'b0;
    in_req.opcode = HF_OP_WR;
    in_req.subch = HF_SUBCH_W'(own_ext / 1024);
    in_req.line[31:22] = 10'((own_ext % 1024) + 5);
    in_valid = 1'b1;
    inflight.push_back('{req: in_req, stale: 1'b0});
    set_perm(own_ext + 5, HF_PERM_RO);
    observe();
    @(negedge clk);
    cycle++;
    in_valid = 1'b0;
    tb_wr_valid = 1'b0;
    repeat (6) begin
      observe();
      @(negedge clk);
      cycle++;
    end
    check(inflight.size() == 0, "directed requests left over");
    check(revoke_hits == 4, $sformatf("directed revokes caught %0d of 4", revoke_hits));
    check(perm_errs == 5, $sformatf("directed cases gave %0d violations, want 5", perm_errs));
  endtask

  // Flush requests held in both stages, as a retiring port does. They leave
  // without allocation, error or violation.
  task automatic directed_flush();
    bit stale;
    int held_requests;
    $display("firewall: directed flush at cycle %0d", cycle);
    offer_valid = 1'b1;
    err_ready = 1'b0;
    q_ready = '0;
    for (int i = 0; i < 2; i++) begin
      @(negedge clk);
      cycle++;
      do in_req = draw_request(stale); while (stale);
      in_req.dec_err = i == 1;
      in_valid = 1'b1;
      inflight.push_back('{req: in_req, stale: 1'b0});
      observe();
    end
    @(negedge clk);
    cycle++;
    in_valid = 1'b0;
    repeat (3) begin
      observe();
      @(negedge clk);
      cycle++;
    end
    check(busy && u_dut.s1_valid_q && u_dut.s2_valid_q, "flush requests not held in both stages");
    held_requests = inflight.size();
    flush = 1'b1;
    q_ready = '1;
    err_ready = 1'b1;
    for (int i = 0; i < 4; i++) begin
      #1;
      check(!take && !err_valid && !violation, "flushed request allocated or answered");
      @(negedge clk);
      cycle++;
    end
    check(!busy, "firewall still busy after the flush");
    check(held_requests == 2, $sformatf("%0d requests held for the flush", held_requests));
    while (inflight.size() != 0) begin
      tag_used[inflight[0].req.tag] = 1'b0;
      tag_busy[inflight[0].req.tag] = 1'b0;
      void'(inflight.pop_front());
    end
    flush = 1'b0;
  endtask

  // Draw an allowed, live request to one of the host's own read-write
  // extents that no other case touches
  function automatic hf_pipe_t gate_request();
    hf_pipe_t req;
    bit stale;
    forever begin
      req = draw_request(stale);
      if (!stale) break;
      tag_used[req.tag] = 1'b0;
      tag_busy[req.tag] = 1'b0;
    end
    req.dec_err = 1'b0;
    req.subch = HF_SUBCH_W'(GateSubch);
    req.line[31:22] = 10'(GateSlot + next_rand() % 8);
    return req;
  endfunction

  // One cycle of the gate cases. While primed, stage 2 holds an allowed
  // request with a queue slot in every cycle, so the take follows from the
  // count and the flag alone: below the reserve or open in the cycle before
  // it must happen, and it must not if it would leave the host closed above
  // the reserve. At the reserve with a response back in the same cycle
  // either is allowed. At TrkHostMax waiting it must not, open or not.
  task automatic gate_cycle(bit open, bit back, bit offer);
    int must;
    @(negedge clk);
    cycle++;
    tb_wr_valid  = 1'b0;
    revoke_valid = 1'b0;
    if (in_fired) begin
      in_valid = 1'b0;
      in_fired = 1'b0;
    end
    if (!in_valid && gate_feed) begin
      in_req   = gate_request();
      in_valid = 1'b1;
      inflight.push_back('{req: in_req, stale: 1'b0});
    end
    rsp_open = open;
    rsp_back = back;
    offer_valid = offer;
    offer_entry = HF_ENTRY_W'(next_rand());
    observe();
    if (!gate_primed) must = -1;
    else if (!offer) must = 0;
    else if (waiting >= HostMax) must = 0;
    else if (waiting < Reserved || open_prev) must = 1;
    else if (waiting + 1 - int'(back) > Reserved) must = 0;
    else must = -1;
    if (must >= 0) begin
      check(take == must[0], $sformatf(
            "gate: take %0d, want %0d, %0d waiting, open %0d cycle before, back %0d",
            take,
            must,
            waiting,
            open_prev,
            back
            ));
    end
    if (take) begin
      gate_takes++;
      gate_last_take = cycle;
      if (gate_feed) gate_primed = 1'b1;
    end
    gate_after = waiting + int'(take) - int'(back);
    if (gate_after > gate_peak) gate_peak = gate_after;
  endtask

  // Start a gate case: count its takes and its peak afresh
  task automatic gate_case(input string name);
    $display("firewall: gate case %s at cycle %0d, %0d requests waiting", name, cycle, gate_after);
    gate_takes = 0;
    gate_last_take = -1;
    gate_peak = gate_after;
  endtask

  // Tracker gate. Traffic that could take an offer in every cycle meets a
  // host that is closed, opened for one cycle, opened for a run, given
  // responses back while closed, kept closed below its reserve, toggled
  // every cycle and kept open up to TrkHostMax waiting.
  task automatic directed_gate();
    int first;
    int last_open;
    bit capped;
    $display("firewall: directed tracker gate at cycle %0d", cycle);
    q_ready = '1;
    err_ready = 1'b1;
    in_valid = 1'b0;
    in_fired = 1'b0;
    gate_after = waiting;

    // Give back the responses of the earlier cases with no offer
    gate_case("return");
    while (gate_after > 0) gate_cycle(1'b0, 1'b1, 1'b0);
    repeat (2) gate_cycle(1'b0, 1'b0, 1'b0);
    check(gate_after == 0 && inflight.size() == 0, $sformatf(
          "gate: %0d waiting and %0d requests left before the cases", gate_after, inflight.size()));

    // Closed from the start: takes stop at exactly the reserve
    gate_case("closed_fill");
    gate_feed = 1'b1;
    repeat (Reserved + 16) gate_cycle(1'b0, 1'b0, 1'b1);
    check(gate_primed, "gate: traffic never took an offer");
    check(gate_after == Reserved && gate_peak == Reserved && gate_takes == Reserved, $sformatf(
          "closed_fill: %0d takes, %0d waiting, peak %0d, want exactly %0d",
          gate_takes,
          gate_after,
          gate_peak,
          Reserved
          ));

    // Open for one cycle: one take, in the next cycle
    gate_case("open_one_cycle");
    gate_cycle(1'b1, 1'b0, 1'b1);
    first = cycle;
    repeat (8) gate_cycle(1'b0, 1'b0, 1'b1);
    check(gate_takes == 1 && gate_last_take == first + 1 && gate_after == Reserved + 1, $sformatf(
          "open_one_cycle: %0d takes, last at +%0d, %0d waiting",
          gate_takes,
          gate_last_take - first,
          gate_after
          ));

    // Open for a run of 20 cycles: 20 takes, the last one cycle after it
    gate_case("open_run");
    repeat (20) gate_cycle(1'b1, 1'b0, 1'b1);
    last_open = cycle;
    repeat (8) gate_cycle(1'b0, 1'b0, 1'b1);
    check(gate_takes == 20 && gate_last_take == last_open + 1 && gate_after == Reserved + 21,
          $sformatf(
          "open_run: %0d takes, last at +%0d after the run, %0d waiting",
          gate_takes,
          gate_last_take - last_open,
          gate_after
          ));

    // Responses back while closed: takes again once below the reserve,
    // never above it
    gate_case("free_closed");
    capped = 1'b0;
    repeat (26) begin
      gate_cycle(1'b0, 1'b1, 1'b1);
      check(!capped || gate_after <= Reserved, $sformatf(
            "free_closed: %0d waiting after reaching the reserve", gate_after));
      if (gate_after <= Reserved) capped = 1'b1;
    end
    repeat (8) begin
      gate_cycle(1'b0, 1'b0, 1'b1);
      check(gate_after <= Reserved, $sformatf(
            "free_closed: %0d waiting after the responses", gate_after));
    end
    check(capped && gate_after == Reserved && gate_takes == 5, $sformatf(
          "free_closed: %0d takes, %0d waiting, want 5 and %0d", gate_takes, gate_after, Reserved));

    // Kept closed below the reserve: takes in every cycle up to it
    gate_case("closed_below_reserve");
    repeat (20) gate_cycle(1'b0, 1'b1, 1'b0);
    check(gate_after == Reserved - 20 && gate_takes == 0, $sformatf(
          "closed_below_reserve: %0d waiting and %0d takes with no offer", gate_after, gate_takes));
    first = cycle;
    repeat (28) gate_cycle(1'b0, 1'b0, 1'b1);
    check(gate_takes == 20 && gate_last_take == first + 20 && gate_after == Reserved, $sformatf(
          "closed_below_reserve: %0d takes, last at +%0d, %0d waiting",
          gate_takes,
          gate_last_take - first,
          gate_after
          ));

    // Toggle the flag every cycle: a take after each open cycle only
    gate_case("toggle");
    repeat (10) begin
      gate_cycle(1'b1, 1'b0, 1'b1);
      gate_cycle(1'b0, 1'b0, 1'b1);
      check(take, "toggle: no take after an open cycle");
    end
    repeat (4) gate_cycle(1'b0, 1'b0, 1'b1);
    check(gate_takes == 10 && gate_after == Reserved + 10 && gate_peak == Reserved + 10, $sformatf(
          "toggle: %0d takes, %0d waiting", gate_takes, gate_after));

    // Open for good with no response back: takes stop at exactly TrkHostMax
    // waiting, and each response back then lets one more in
    gate_case("host_max");
    repeat (HostMax) gate_cycle(1'b1, 1'b0, 1'b1);
    check(gate_after == HostMax && gate_peak == HostMax, $sformatf(
          "host_max: %0d waiting, peak %0d, want %0d", gate_after, gate_peak, HostMax));
    repeat (8) gate_cycle(1'b1, 1'b0, 1'b1);
    check(gate_after == HostMax, $sformatf("host_max: %0d waiting while open", gate_after));
    gate_case("host_max_back");
    repeat (3) begin
      gate_cycle(1'b1, 1'b1, 1'b1);
      repeat (4) gate_cycle(1'b1, 1'b0, 1'b1);
    end
    check(gate_takes == 3 && gate_after == HostMax, $sformatf(
          "host_max_back: %0d takes, %0d waiting", gate_takes, gate_after));

    // Stop the traffic, give responses back so that the held requests get
    // in, and give every response back
    gate_case("drain");
    gate_feed   = 1'b0;
    gate_primed = 1'b0;
    repeat (8) gate_cycle(1'b1, 1'b1, 1'b1);
    check(in_valid == 1'b0 || in_fired, "gate: last request not accepted");
    in_valid = 1'b0;
    in_fired = 1'b0;
    check(inflight.size() == 0, $sformatf("gate: %0d requests left over", inflight.size()));
    while (gate_after > 0) gate_cycle(1'b1, 1'b1, 1'b0);
    offer_valid = 1'b0;
    rsp_back = 1'b0;
  endtask

  initial begin
    int reset_at;
    rng = 64'h0f1e_2d3c_4b5a_6978;
    passed = 0;
    failed = 0;
    cycle = 0;
    sent_count = 0;
    allocs = 0;
    decode_errs = 0;
    perm_errs = 0;
    stale_drops = 0;
    queue_stalls = 0;
    offer_stalls = 0;
    revoke_hits = 0;
    ro_write_errs = 0;
    ro_reads = 0;
    in_valid = 1'b0;
    in_req = '0;
    tb_wr_valid = 1'b0;
    tb_wr_addr = '0;
    tb_wr_data = '0;
    tb_wr_mask = '0;
    revoke_valid = 1'b0;
    revoke_ext = '0;
    offer_valid = 1'b0;
    offer_entry = '0;
    q_ready = '0;
    err_ready = 1'b0;
    flush = 1'b0;
    rsp_back = 1'b0;
    rsp_open = 1'b0;
    waiting = 0;
    waiting_max = 0;
    open_prev = 1'b0;
    open_takes = 0;
    closed_takes = 0;
    reserve_waits = 0;
    open_cycles = 0;
    backs = 0;
    gate_feed = 1'b0;
    gate_primed = 1'b0;
    for (int t = 0; t < HF_TAGS; t++) tag_gen[t] = HF_GEN_W'(next_rand());
    for (int i = 0; i < HotExtents; i++) begin
      hot[i] = HF_EXT_W'((next_rand() % 8) * 1024 + (i % 2 == 0 ? HostId : next_rand() % 8) * 128 +
                         next_rand() % 4);
    end
    $display("firewall: start, host %0d, %0d requests", HostId, Requests);
    reset_and_load();
    directed_revoke();
    directed_flush();
    directed_gate();
    waiting_max = 0;
    open_takes = 0;
    closed_takes = 0;
    reserve_waits = 0;

    // Random traffic with a reset in the middle
    reset_at = Requests / 2;
    while (sent_count < Requests || inflight.size() != 0) begin
      @(negedge clk);
      cycle++;
      if (reset_at > 0 && sent_count >= reset_at) begin
        reset_at = -1;
        $display("firewall: reset in mid-traffic at cycle %0d", cycle);
        reset_and_load();
        continue;
      end
      random_cycle(sent_count < Requests * 3 / 4 ? 5 : 0);
      observe();
      if (sent_count % 3000 == 0 && in_valid && in_ready) begin
        $display("firewall: %0d requests sent", sent_count);
      end
      if (cycle > CycleLimit) begin
        check(1'b0, "watchdog expired");
        break;
      end
    end

    $display("firewall: %0d allocated, %0d decode misses, %0d violations, %0d stale drops", allocs,
             decode_errs, perm_errs, stale_drops);
    $display("firewall: %0d queue stalls, %0d offer stalls, %0d revoked requests", queue_stalls,
             offer_stalls, revoke_hits);
    $display("firewall: %0d reads and %0d refused writes on read-only extents", ro_reads,
             ro_write_errs);
    check(ro_reads > 50 && ro_write_errs > 50, "read-only mix too thin");
    check(allocs > 1000 && decode_errs > 100 && perm_errs > 1000 && stale_drops > 100,
          "outcome mix too thin");
    check(queue_stalls > 100 && offer_stalls > 100 && revoke_hits > 3, "stall mix too thin");
    $display("firewall: %0d takes above the reserve, %0d takes while closed, peak %0d waiting",
             open_takes, closed_takes, waiting_max);
    $display("firewall: %0d cycles closed at the reserve with an offer, %0d open cycles, %0d back",
             reserve_waits, open_cycles, backs);
    check(
        open_takes > 200 && closed_takes > 200 && reserve_waits > 500 && waiting_max > 2 * Reserved,
        "tracker gate mix too thin");
    $display("firewall: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "firewall failed");
    $finish;
  end

endmodule
