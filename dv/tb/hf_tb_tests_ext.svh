// Extent manager and firewall tests

  // Register offsets
  localparam logic [HF_APB_ADDR_W-1:0] RegCommit = 16'h0008;
  localparam logic [HF_APB_ADDR_W-1:0] RegReleaseTimeout = 16'h0034;
  localparam logic [HF_APB_ADDR_W-1:0] RegExtTarget = 16'h0050;
  localparam logic [HF_APB_ADDR_W-1:0] RegExtOwner = 16'h0054;
  localparam logic [HF_APB_ADDR_W-1:0] RegExtCmd = 16'h0058;
  localparam logic [HF_APB_ADDR_W-1:0] RegExtStatus = 16'h005C;
  localparam logic [HF_APB_ADDR_W-1:0] RegEvqStatus = 16'h0060;
  localparam logic [HF_APB_ADDR_W-1:0] RegEvqHead1 = 16'h0068;
  localparam logic [HF_APB_ADDR_W-1:0] RegEvqPop = 16'h006C;
  localparam logic [HF_APB_ADDR_W-1:0] RegWinBase = 16'h1000;

  // Pool used by these tests: slots 1016 to 1023 of every subchannel, owned by host 7 at reset
  // and reached by every host through window 1 at 256 GB
  localparam int PoolSlot = 1016;
  localparam int PoolSlots = 8;
  localparam longint PoolBase = 1024;
  localparam longint StatusPollLimit = 40000;
  localparam longint HandoffLimit = 2000;

  longint apb_done = 0;
  bit busy_refused = 1'b0;
  logic [HF_APB_DATA_W-1:0] apb_rdata;
  logic apb_err;

  // Record every completed APB access
  always @(posedge clk) begin
    if (rst_ni && apb_psel && apb_penable && apb_pready) begin
      apb_done++;
      apb_rdata = apb_prdata;
      apb_err   = apb_pslverr;
    end
  end

  // Queue one access and wait for its end
  task automatic apb_access_wait(bit write, logic [HF_APB_ADDR_W-1:0] addr,
                                 logic [HF_APB_DATA_W-1:0] data = '0);
    apb_op_t op;
    longint target;
    while (apb_q.size() > 0 || apb_psel) run_cycles(1);
    target = apb_done + 1;
    op = '{check: ApbRandom, default: '0};
    op.write = write;
    op.addr = addr;
    op.data = data;
    apb_q.push_back(op);
    while (apb_done < target) run_cycles(1);
    if (apb_err) begin
      tb_error($sformatf("apb %s 0x%04x answered with PSLVERR", write ? "write" : "read", addr));
    end
  endtask

  task automatic apb_write_wait(logic [HF_APB_ADDR_W-1:0] addr, logic [HF_APB_DATA_W-1:0] data);
    apb_access_wait(1'b1, addr, data);
  endtask

  task automatic apb_read_wait(logic [HF_APB_ADDR_W-1:0] addr,
                               output logic [HF_APB_DATA_W-1:0] data);
    apb_access_wait(1'b0, addr);
    data = apb_rdata;
  endtask

  // Host address of line index on pool extent k of one subchannel, through window 1
  function automatic logic [HF_HOST_LINE_W-1:0] pool_addr(int subch, int k, longint index);
    return HF_HOST_LINE_W'(PoolBase << HF_EXT_LINE_W) +
        host_addr(subch, (longint'(k) << HF_EXT_LINE_W) + index);
  endfunction

  function automatic int pool_ext(int subch, int k);
    return subch * 1024 + PoolSlot + k;
  endfunction

  // Program window w of a host and commit it
  task automatic set_window(int host, int w, longint base, longint size, int ways_log2,
                            int local_base);
    logic [HF_APB_ADDR_W-1:0] at = RegWinBase + HF_APB_ADDR_W'(16'h100 * host + 16'h10 * w);
    apb_write_wait(at + 4, 32'(size));
    apb_write_wait(at + 8, {6'b0, 10'(local_base), 5'b0, 3'd0, 3'b0, 1'b1, 2'b0, 2'(ways_log2)});
    apb_write_wait(at, {1'b1, 13'b0, 18'(base)});
    apb_write_wait(RegCommit, 32'h1);
  endtask

  // Give every host window 1 over the pool
  task automatic open_pool();
    $display("[%0d] ext: window 1 of every host covers the pool", cycle);
    run_cycles(PartitionLoadCycles);
    for (int h = 0; h < NumHosts; h++) begin
      set_window(h, 1, PoolBase, PoolSlots * NumSubch, 3, PoolSlot);
    end
  endtask

  task automatic ext_start(hf_ext_op_e op, int ext, int owner, logic [7:0] share,
                           output int result);
    apb_write_wait(RegExtTarget, 32'(ext));
    apb_write_wait(RegExtOwner, {16'b0, share, 5'b0, 3'(owner)});
    apb_write_wait(RegExtCmd, {1'b1, 29'b0, 2'(op)});

    // Ownership changes in the model as the commit is sent
    result = hf_model_ext_cmd(int'(op), ext, owner, int'(share));
    if (result == 0) ext_cmd_cycle[ext] = cycle;
    apb_write_wait(RegCommit, 32'h1);
  endtask

  // Poll the status to the end of the command and check it against the model
  task automatic ext_finish(int ext, int result, bit expect_timeout = 1'b0,
                            logic [7:0] expect_holders = '0);
    logic [HF_APB_DATA_W-1:0] status;
    longint start = cycle;
    do begin
      apb_read_wait(RegExtStatus, status);
      if (status[0]) run_cycles(16);
    end while (status[0] && cycle - start < StatusPollLimit);
    $display("[%0d] ext: extent %0d status 0x%08x after %0d cycles", cycle, ext, status,
             cycle - start);
    if (status[0]) tb_error($sformatf("ext: command still busy after %0d cycles", cycle - start));
    // A command refused while this one ran leaves the error flag set
    if (result == 0) begin
      if (!status[1] || status[2] != busy_refused || status[3] != expect_timeout ||
          status[15:8] != (expect_timeout ? expect_holders : 8'h00)) begin
        tb_error($sformatf(
                 "ext: extent %0d status 0x%08x, expected done, timeout %0d, holders 0x%02x",
                 ext,
                 status,
                 expect_timeout,
                 expect_holders
                 ));
      end else begin
        tb_pass();
      end
      hf_model_ext_settled(ext, int'(status[3]));
      busy_refused = 1'b0;
    end else if (!status[2]) begin
      tb_error($sformatf("ext: extent %0d status 0x%08x, expected error", ext, status));
    end else begin
      tb_pass();
    end
  endtask

  task automatic ext_command(hf_ext_op_e op, int ext, int owner, logic [7:0] share,
                             bit expect_timeout = 1'b0, logic [7:0] expect_holders = '0);
    int result;
    ext_start(op, ext, owner, share, result);
    ext_finish(ext, result, expect_timeout, expect_holders);
  endtask

  // A command sent while a release runs is refused and leaves the release running
  task automatic ext_refused_busy(hf_ext_op_e op, int ext, int owner);
    int result;
    logic [HF_APB_DATA_W-1:0] status;
    ext_start(op, ext, owner, '0, result);
    apb_read_wait(RegExtStatus, status);
    if (result != 2 || !status[0] || !status[2]) begin
      tb_error($sformatf("ext: command while busy gave status 0x%08x, model %0d", status, result));
    end else begin
      tb_pass();
    end
    busy_refused = 1'b1;
  endtask

  task automatic wait_ext_idle(int host, int ext, longint limit = DrainLimit);
    longint start = cycle;
    int key = host * HF_EXTENTS + ext;
    while (ext_open.exists(key) && ext_open[key] > 0 && cycle - start < limit) run_cycles(1);
    if (ext_open.exists(key) && ext_open[key] > 0) begin
      tb_error($sformatf("host %0d still has %0d requests on extent %0d", host, ext_open[key], ext
               ));
    end
  endtask

  // Read the head of the event queue and pop it
  task automatic expect_event(hf_event_e kind, logic [7:0] hosts = 8'hff);
    logic [HF_APB_DATA_W-1:0] head;
    apb_read_wait(RegEvqHead1, head);
    if (!head[31] || head[3:0] != kind || (hosts != 8'hff && head[23:16] != hosts)) begin
      tb_error($sformatf(
               "ext: event head 0x%08x, expected kind %0d hosts 0x%02x", head, kind, hosts));
    end else begin
      tb_pass();
    end
    apb_write_wait(RegEvqPop, 32'h1);
  endtask

  // Foreign reads, full writes and partial writes are refused without data
  task automatic test_perm_pool();
    logic [HF_HOST_LINE_W-1:0] addr;
    open_pool();
    for (int h = 0; h < NumHosts - 1; h++) begin
      for (int i = 0; i < 6; i++) begin
        addr = pool_addr(rng_below(rng, NumSubch), rng_below(rng, PoolSlots), rng_below(rng, 4096));
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
        push(h, HF_OP_RD, any_addr());
      end
    end

    // The owner reads its lines after the refused writes
    for (int i = 0; i < 16; i++) push(7, HF_OP_RD, pool_addr(i % NumSubch, i % PoolSlots, i));
    wait_idle();
    if (hf_model_stat(StatPermErr) < 100) tb_error("perm_err: too few refused accesses");
  endtask

  // Writes in flight when their extent is released land only if they were allocated first
  task automatic test_ext_release_inflight();
    int ext = pool_ext(2, 3);
    open_pool();
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 60;
      wr_latency[s] = 40;
    end
    for (int i = 0; i < 200; i++) begin
      push(7, i % 3 == 0 ? HF_OP_WR_PTL : HF_OP_WR, pool_addr(2, 3, i % 40), rng_next(rng) | 64'h1);
      if (i % 5 == 0) push(7, HF_OP_RD, pool_addr(2, 3, i % 40));
    end
    run_cycles(150);
    $display("[%0d] ext: releasing extent %0d with %0d requests of host 7 open", cycle, ext,
             outstanding[7]);
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    wait_host_idle(7);
    $display("[%0d] ext: %0d requests of host 7 refused by the release", cycle, race_refused[7]);
    if (race_refused[7] == 0) tb_error("ext: the release met no request in flight");

    // Host 1 takes the extent over and must see exactly the writes that landed
    ext_command(HF_EXT_ADD, ext, 1, '0);
    for (int i = 0; i < 40; i++) push(1, HF_OP_RD, pool_addr(2, 3, i));
    for (int i = 0; i < 8; i++) push(7, HF_OP_RD, pool_addr(2, 3, i));
    wait_idle();
  endtask

  // A request held between permission read and check is refused by the release
  task automatic test_ext_stall_dr8();
    int ext = pool_ext(4, 1);
    int result;
    open_pool();
    push(7, HF_OP_WR, pool_addr(4, 1, 0));
    wait_idle();

    // Stop AR and AW on subchannel 4 so host 7's queue fills and its next write waits
    ar_ready_pct[4] = 0;
    aw_ready_pct[4] = 0;
    for (int i = 0; i < 40; i++) push(7, HF_OP_WR, pool_addr(4, 1, i + 1));
    run_cycles(300);
    $display("[%0d] ext: host 7 stalled with %0d requests open", cycle, outstanding[7]);
    ext_start(HF_EXT_RELEASE, ext, 0, '0, result);
    run_cycles(200);
    ar_ready_pct[4] = 100;
    aw_ready_pct[4] = 100;
    ext_finish(ext, result);
    wait_host_idle(7);
    if (race_refused[7] == 0) tb_error("ext: no stalled request was refused");

    // Host 0 takes the extent over and must find no late write of host 7
    ext_command(HF_EXT_ADD, ext, 0, '0);
    for (int i = 0; i < 42; i++) push(0, HF_OP_RD, pool_addr(4, 1, i));
    wait_idle();
  endtask

  // An unrelated host that withholds responses does not hold up a release, and the release
  // of its own extent times out naming it
  task automatic test_ext_withhold_dr9();
    int other = pool_ext(1, 0);
    int own = pool_ext(3, 5);
    int result;
    open_pool();
    ext_command(HF_EXT_RELEASE, own, 0, '0);
    ext_command(HF_EXT_ADD, own, 2, '0);
    apb_write_wait(RegReleaseTimeout, 32'd3000);
    apb_write_wait(RegCommit, 32'h1);

    // Host 2 fills its read contexts on subchannel 3 and takes no responses.
    // Its writes would land, so only reads keep accesses of it waiting.
    timeout_ok[2]  = 1'b1;
    credit_hold[2] = 1'b1;
    for (int i = 0; i < 120; i++) push(2, HF_OP_RD, pool_addr(3, 5, i));
    gen_en[7]  = 1'b1;
    hot_pct[7] = 100;
    for (int i = 0; i < 8; i++) hot_lines[7].push_back(pool_addr(1, 0, i));
    run_cycles(500);

    // Host 7's extent drains while host 2 withholds
    ext_command(HF_EXT_RELEASE, other, 0, '0);
    gen_en[7] = 1'b0;
    hot_lines[7].delete();
    wait_host_idle(7);

    // Host 2's own extent cannot drain, and commands meanwhile are refused
    ext_start(HF_EXT_RELEASE, own, 0, '0, result);
    run_cycles(100);
    ext_refused_busy(HF_EXT_ADD, other, 4);
    ext_refused_busy(HF_EXT_RELEASE, pool_ext(0, 0), 0);
    ext_finish(own, result, 1'b1, 8'h04);

    // The extent stays closed to every host, and a retry while host 2 is silent times out again
    ext_command(HF_EXT_ADD, own, 3, '0);
    ext_command(HF_EXT_RELEASE, own, 0, '0, 1'b1, 8'h04);
    credit_hold[2] = 1'b0;
    wait_host_idle(2);
    push(3, HF_OP_RD, pool_addr(3, 5, 0));
    push(2, HF_OP_RD, pool_addr(3, 5, 0));
    ext_command(HF_EXT_ADD, other, 4, '0);
    push(4, HF_OP_RD, pool_addr(1, 0, 1));
    wait_idle();
  endtask

  // After a handoff the new owner's first accesses to the old owner's lines never park
  task automatic test_ext_reassign_r21();
    int ext = pool_ext(5, 2);
    longint start;
    open_pool();
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    ext_command(HF_EXT_ADD, ext, 0, '0);
    timeout_ok[0] = 1'b1;
    credit_hold[0] = 1'b1;
    for (int i = 0; i < 12; i++) push(0, HF_OP_WR, pool_addr(5, 2, i));
    for (int i = 0; i < 4; i++) push(0, HF_OP_RD, pool_addr(5, 2, 20 + i));
    run_cycles(600);
    $display("[%0d] ext: host 0 withholds %0d responses", cycle, outstanding[0]);
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    ext_command(HF_EXT_ADD, ext, 1, '0);
    start = cycle;
    for (int i = 0; i < 12; i++) begin
      push(1, HF_OP_RD, pool_addr(5, 2, i));
      push(1, HF_OP_WR, pool_addr(5, 2, i));
      push(1, HF_OP_RD, pool_addr(5, 2, 20 + (i % 4)));
    end
    wait_host_idle(1, HandoffLimit);
    $display("[%0d] ext: host 1 finished its first accesses in %0d cycles", cycle, cycle - start);
    if (outstanding[1] == 0) tb_pass();
    credit_hold[0] = 1'b0;
    wait_idle();
  endtask

  // A read-only share serves two hosts while writes to it are refused
  task automatic test_ext_share();
    int ext = pool_ext(6, 4);
    open_pool();
    for (int i = 0; i < 8; i++) push(7, HF_OP_WR, pool_addr(6, 4, i));
    wait_idle();
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    ext_command(HF_EXT_SHARE, ext, 0, 8'b0000_0110);
    ext_command(HF_EXT_ADD, ext, 3, '0);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 8; i++) begin
        push(1, HF_OP_RD, pool_addr(6, 4, i));
        push(2, HF_OP_RD, pool_addr(6, 4, i));
        push(3, HF_OP_WR, pool_addr(6, 4, i));
        push(3, HF_OP_RD, pool_addr(6, 4, i));
        if (round == 0) push(1, HF_OP_WR_PTL, pool_addr(6, 4, i), 64'hff);
        if (round == 1) push(2, HF_OP_WR, pool_addr(6, 4, i));
        if (round == 2) push(7, HF_OP_RD, pool_addr(6, 4, i));
      end
    end
    wait_idle();

    // Release the share while both readers keep reading
    for (int i = 0; i < 40; i++) begin
      push(1, HF_OP_RD, pool_addr(6, 4, i % 8));
      push(2, HF_OP_RD, pool_addr(6, 4, i % 8));
    end
    run_cycles(30);
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    wait_idle();
  endtask

  // Status and events of releases and refused commands with no traffic
  task automatic test_ext_events();
    int ext = pool_ext(0, 6);
    logic [HF_APB_DATA_W-1:0] queued;
    open_pool();
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    expect_event(HF_EV_EXT_DONE, 8'h80);
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    expect_event(HF_EV_EXT_ERR);
    ext_command(HF_EXT_SHARE, ext, 0, 8'h00);
    expect_event(HF_EV_EXT_ERR);
    ext_command(HF_EXT_ADD, ext, 5, '0);
    ext_command(HF_EXT_ADD, ext, 6, '0);
    expect_event(HF_EV_EXT_ERR);
    apb_read_wait(RegEvqStatus, queued);
    if (queued[6:0] != 0) tb_error($sformatf("ext: %0d events left", queued[6:0]));
    else tb_pass();
    push(5, HF_OP_WR, pool_addr(0, 6, 3));
    push(5, HF_OP_RD, pool_addr(0, 6, 3));
    push(6, HF_OP_RD, pool_addr(0, 6, 3));
    wait_idle();
  endtask

  // Pop firewall records, then check the extent record at the head
  task automatic expect_ext_event(hf_event_e kind, logic [7:0] hosts);
    logic [HF_APB_DATA_W-1:0] head;
    int skipped = 0;
    apb_read_wait(RegEvqHead1, head);
    while (head[31] && head[3:0] == HF_EV_FIREWALL && skipped < 64) begin
      apb_write_wait(RegEvqPop, 32'h1);
      skipped++;
      apb_read_wait(RegEvqHead1, head);
    end
    if (skipped > 0) $display("[%0d] ext: %0d firewall records passed over", cycle, skipped);
    expect_event(kind, hosts);
  endtask

  // A release held by memory times out and leaves the extent closed. A retry while memory
  // still holds it times out again, and one after memory has answered frees the extent.
  task automatic test_ext_timeout_closed();
    int ext = pool_ext(7, 7);
    open_pool();
    apb_write_wait(RegReleaseTimeout, 32'd500);
    apb_write_wait(RegCommit, 32'h1);
    rd_latency[7] = 3000;
    latency_jitter[7] = 0;
    for (int i = 0; i < 4; i++) push(7, HF_OP_RD, pool_addr(7, 7, i));
    run_cycles(100);
    ext_command(HF_EXT_RELEASE, ext, 0, '0, 1'b1, 8'h80);
    expect_event(HF_EV_EXT_TIMEOUT, 8'h80);
    ext_command(HF_EXT_ADD, ext, 2, '0);
    expect_event(HF_EV_EXT_ERR);
    ext_command(HF_EXT_RELEASE, ext, 0, '0, 1'b1, 8'h80);
    expect_event(HF_EV_EXT_TIMEOUT, 8'h80);
    for (int h = 0; h < NumHosts; h++) push(h, HF_OP_RD, pool_addr(7, 7, 1));
    wait_host_idle(7);
    rd_latency[7] = 20;
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    expect_ext_event(HF_EV_EXT_DONE, 8'h80);
    ext_command(HF_EXT_ADD, ext, 2, '0);
    for (int h = 0; h < NumHosts; h++) push(h, HF_OP_RD, pool_addr(7, 7, 1));
    wait_idle();
  endtask

  // A release times out behind a host that takes no responses. After that host's port reset a
  // retried release completes, and the next owner reads the old contents and writes its own.
  task automatic test_ext_release_retry();
    int ext = pool_ext(3, 5);
    int silent = 2;
    int next_owner = 4;
    open_pool();
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    expect_ext_event(HF_EV_EXT_DONE, 8'h80);
    ext_command(HF_EXT_ADD, ext, silent, '0);
    apb_write_wait(RegReleaseTimeout, 32'd3000);
    apb_write_wait(RegCommit, 32'h1);

    // The holder writes known contents, then fills its contexts and takes no responses
    for (int i = 0; i < 16; i++) push(silent, HF_OP_WR, pool_addr(3, 5, i));
    wait_host_idle(silent);
    timeout_ok[silent]  = 1'b1;
    credit_hold[silent] = 1'b1;
    for (int i = 0; i < 120; i++) begin
      push(silent, i % 2 == 0 ? HF_OP_RD : HF_OP_WR, pool_addr(3, 5, 16 + i % 40));
    end
    run_cycles(500);

    // The release times out naming the holder, and so does a retry while it stays silent
    ext_command(HF_EXT_RELEASE, ext, 0, '0, 1'b1, 8'(1 << silent));
    expect_ext_event(HF_EV_EXT_TIMEOUT, 8'(1 << silent));
    ext_command(HF_EXT_ADD, ext, next_owner, '0);
    expect_ext_event(HF_EV_EXT_ERR, 8'h00);
    ext_command(HF_EXT_RELEASE, ext, 0, '0, 1'b1, 8'(1 << silent));
    expect_ext_event(HF_EV_EXT_TIMEOUT, 8'(1 << silent));

    // Reset the holder's port, then retry
    $display("[%0d] ext: port reset of host %0d with %0d requests open", cycle, silent,
             outstanding[silent]);
    raise_port_reset(silent);
    dir_q[silent].delete();
    credit_hold[silent] = 1'b0;
    lower_port_reset(silent, 1);
    wait_port_back(silent);
    check_retire(silent, "ext_release_retry");
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    expect_ext_event(HF_EV_EXT_DONE, 8'(1 << silent));

    // The next owner finds the old contents and its own writes land
    ext_command(HF_EXT_ADD, ext, next_owner, '0);
    for (int i = 0; i < 56; i++) push(next_owner, HF_OP_RD, pool_addr(3, 5, i));
    for (int i = 0; i < 56; i++) begin
      push(next_owner, i % 4 == 0 ? HF_OP_WR_PTL : HF_OP_WR, pool_addr(3, 5, i),
           rng_next(rng) | 64'h1);
      push(next_owner, HF_OP_RD, pool_addr(3, 5, i));
    end
    push(silent, HF_OP_RD, pool_addr(3, 5, 0));
    push(silent, HF_OP_WR, pool_addr(3, 5, 1));
    wait_idle();
  endtask

  // Random handoffs under random traffic; the scoreboard refuses every access that the model
  // does not allow when the request is sent
  task automatic test_ext_random();
    int owner[NumSubch * PoolSlots];
    int ext;
    int slot;
    random_memory(60);
    open_pool();
    for (int h = 0; h < NumHosts; h++) begin
      random_traffic(h);
      miss_pct[h] = 0;
      poison_pct[h] = 0;
      hot_pct[h] = 50;
      hot_lines[h].delete();
    end
    for (int i = 0; i < NumSubch * PoolSlots; i++) owner[i] = 7;

    // Every host probes a few pool lines that it does not own
    for (int h = 0; h < NumHosts - 1; h++) begin
      for (int i = 0; i < 4; i++) hot_lines[h].push_back(pool_addr(i * 2, h, i));
    end
    for (int i = 0; i < NumSubch * PoolSlots; i++) begin
      hot_lines[7].push_back(pool_addr(i / PoolSlots, i % PoolSlots, 7));
    end
    for (int round = 0; round < 12; round++) begin
      run_cycles(1500);
      slot = rng_below(rng, NumSubch * PoolSlots);
      ext  = pool_ext(slot / PoolSlots, slot % PoolSlots);
      ext_command(HF_EXT_RELEASE, ext, 0, '0);

      // Hand it to a host with nothing open there; the probes of that host stop first
      owner[slot] = rng_below(rng, NumHosts);
      for (int i = hot_lines[owner[slot]].size() - 1; i >= 0; i--) begin
        int subch;
        longint line;
        void'(hf_model_decode(owner[slot], longint'(hot_lines[owner[slot]][i]), subch, line));
        if (extent_of(subch, line) == ext) hot_lines[owner[slot]].delete(i);
      end
      wait_ext_idle(owner[slot], ext);
      ext_command(HF_EXT_ADD, ext, owner[slot], '0);
      for (int i = 0; i < 4; i++) begin
        hot_lines[owner[slot]].push_back(pool_addr(slot / PoolSlots, slot % PoolSlots, i));
      end
    end
    drain();
  endtask
