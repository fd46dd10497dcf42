// Containment tests: port reset, fatal state and rst_ni in mid-traffic

  localparam longint RetireTarget = 2048;
  localparam real ResetDropLimit = 0.10;
  localparam longint BackLimit = 20000;
  localparam longint TargetWarmup = 3000;
  localparam longint TargetSpan = 5000;
  localparam int TargetResetBase = 1000;
  localparam int CorrectorReads = 200;
  localparam longint RegResetLimit = 16;
  localparam int DegradedLines = 40;
  localparam int DegradedThreshold = 30;
  // Top eight extents of a host, reached by the other host through window 1 at 256 GB
  localparam int DegradedSlot = 120;
  localparam int DegradedSlots = 8;
  localparam int DegradedBase = 1024;

  typedef enum int {
    RmwAbort,
    RmwDrain,
    RmwFatal
  } rmw_case_e;

  typedef enum int {
    ProtoTag,
    ProtoOpcode,
    ProtoMask,
    ProtoCredit,
    ProtoRspCredit
  } proto_case_e;

  typedef enum int {
    TargetAbort,
    TargetDrain,
    TargetLowWeight
  } target_case_e;

  hf_rt_cfg_t rt_settings = hf_default_rt_cfg(Cfg);

  // Runtime settings

  task automatic wait_apb_idle();
    longint start = cycle;
    while ((apb_q.size() > 0 || apb_busy) && cycle - start < 1000) run_cycles(1);
    if (apb_q.size() > 0 || apb_busy) tb_error("apb queue not empty after 1000 cycles");
  endtask

  function automatic void apb_write(logic [HF_APB_ADDR_W-1:0] addr, logic [HF_APB_DATA_W-1:0] data);
    apb_op_t op;
    op = '{check: ApbRandom, default: '0};
    op.write = 1'b1;
    op.addr = addr;
    op.data = data;
    op.check = ApbCfgWrite;
    apb_q.push_back(op);
  endfunction

  function automatic logic [HF_APB_ADDR_W-1:0] host_ctrl_addr(int host);
    return HF_APB_ADDR_W'(reg_offset($sformatf("HOST_CTRL[%0d]", host)));
  endfunction

  function automatic logic [HF_APB_DATA_W-1:0] host_ctrl_value(int host, bit rst_req);
    logic [HF_APB_DATA_W-1:0] value;
    value = (32'(rt_settings.qos_class[host]) << reg_const("HF_PMC_HOST_CTRL_QOS_SHIFT")) &
        reg_const("HF_PMC_HOST_CTRL_QOS_MASK");
    if (rst_req) value |= reg_const("HF_PMC_HOST_CTRL_PORT_RST");
    if (rt_settings.port_rst_drain[host]) value |= reg_const("HF_PMC_HOST_CTRL_DRAIN");
    return value;
  endfunction

  function automatic void apb_commit_settings();
    apb_write(HF_APB_ADDR_W'(reg_offset("COMMIT")), reg_const("HF_PMC_COMMIT_GO"));
  endfunction

  // Write QoS class and reset mode of every host and commit them
  task automatic apply_settings();
    for (int h = 0; h < NumHosts; h++) apb_write(host_ctrl_addr(h), host_ctrl_value(h, 1'b0));
    apb_commit_settings();
    wait_apb_idle();
    $display("[%0d] settings: drain mode 0x%02x, QoS classes 0x%04x", cycle,
             rt_settings.port_rst_drain[NumHosts-1:0], rt_settings.qos_class[NumHosts-1:0]);
  endtask

  task automatic set_mode_all(bit drain_mode);
    for (int h = 0; h < NumHosts; h++) rt_settings.port_rst_drain[h] = drain_mode;
    apply_settings();
  endtask

  // Port reset by the input

  task automatic raise_port_reset(int host);
    @(negedge clk);
    port_rst[host] = 1'b1;
    while (!prst_active[host]) @(negedge clk);
  endtask

  task automatic lower_port_reset(int host, longint hold);
    longint start = cycle;
    while (cycle - start < hold) @(negedge clk);
    port_rst[host] = 1'b0;
  endtask

  // Hold the input until the port reports done, or give up after the limit
  task automatic hold_until_done(int host, longint limit = 4 * RetireTarget);
    longint start = cycle;
    while (prst_done_cycle[host] < 0 && cycle - start < limit) @(negedge clk);
    port_rst[host] = 1'b0;
  endtask

  task automatic wait_port_back(int host, longint limit = BackLimit);
    longint start = cycle;
    while (prst_active[host] && cycle - start < limit) run_cycles(1);
    if (prst_active[host]) begin
      tb_error($sformatf("host %0d still in port reset %0d cycles after the request (done %0s)",
                         host, cycle - prst_req_cycle[host],
                         prst_done_cycle[host] < 0 ? "not seen" : "seen"));
    end
  endtask

  function automatic longint retire_cycles(int host);
    if (prst_done_cycle[host] < 0) return -1;
    return prst_done_cycle[host] - prst_req_cycle[host];
  endfunction

  function automatic void check_retire(int host, string label);
    longint retire = retire_cycles(host);
    if (retire < 0) begin
      tb_error($sformatf("%s: host %0d never reported done", label, host));
    end else if (retire > RetireTarget) begin
      tb_error($sformatf("%s: host %0d retired its %0d requests in %0d cycles, target %0d", label,
                         host, prst_old[host], retire, RetireTarget));
    end else begin
      tb_pass();
    end
  endfunction

  // The host sends a queued request in the cycle it sees the first credit
  function automatic void check_first_request(int host, string label);
    if (first_credit_cycle[host] < 0) begin
      tb_error($sformatf("%s: host %0d got no credit", label, host));
    end else if (first_req_cycle[host] != first_credit_cycle[host]) begin
      tb_error($sformatf("%s: host %0d first request at cycle %0d, first credit at cycle %0d",
                         label, host, first_req_cycle[host], first_credit_cycle[host]));
    end else begin
      tb_pass();
    end
  endfunction

  function automatic longint others_responses(int host);
    longint sum = 0;
    for (int h = 0; h < NumHosts; h++) if (h != host) sum += rsp_count[h];
    return sum;
  endfunction

  function automatic void push_tag(int host, hf_opcode_e opcode, logic [HF_HOST_LINE_W-1:0] addr,
                                   int tag);
    dir_req_t req;
    req = '{default: '0};
    req.opcode = opcode;
    req.addr = addr;
    req.mask = (opcode == HF_OP_WR_PTL) ? (rng_next(rng) | 64'h1) : '1;
    req.data = rng_line(rng);
    req.tag = tag;
    dir_q[host].push_back(req);
  endfunction

  // Reuse every tag that was outstanding at the reset, reads first so a stale answer shows
  function automatic void reuse_old_tags(int host);
    int count = 0;
    foreach (old_tags[host][i]) begin
      case (i % 3)
        0: push_tag(host, HF_OP_RD, any_addr(), old_tags[host][i]);
        1: push_tag(host, HF_OP_WR, any_addr(), old_tags[host][i]);
        default: push_tag(host, HF_OP_WR_PTL, any_addr(), old_tags[host][i]);
      endcase
      count++;
    end
    $display("[%0d] host %0d reuses %0d old tags", cycle, host, count);
  endfunction

  // Requests waiting for the first credit after a reset
  function automatic void push_first(int host);
    logic [HF_HOST_LINE_W-1:0] addr = any_addr();
    push(host, HF_OP_RD, addr);
    push(host, HF_OP_WR, addr);
    push(host, HF_OP_RD, addr);
    push(host, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
    push(host, HF_OP_RD, addr);
  endfunction

  // Tests

  // Three resets of different hosts: input held 300 cycles, a one-cycle pulse, input held to done
  task automatic test_port_reset();
    int victim = rng_below(rng, NumHosts);
    longint others;
    random_memory(70);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    run_cycles(1500);
    for (int round = 0; round < 3; round++) begin
      others = others_responses(victim);
      $display("[%0d] port_reset: round %0d, host %0d", cycle, round, victim);
      raise_port_reset(victim);
      if (round == 0) lower_port_reset(victim, 300);
      else if (round == 1) lower_port_reset(victim, 0);
      else hold_until_done(victim);
      wait_port_back(victim);
      check_retire(victim, "port_reset");
      if (others_responses(victim) == others) begin
        tb_error($sformatf("port_reset: other hosts made no progress while host %0d reset", victim));
      end
      run_cycles(1500);
      victim = (victim + 3) % NumHosts;
    end
    drain();
  endtask

  // Raise the input and check that the port registers it: done and fatal hold through the
  // cycle after the rising input and fall one cycle later
  task automatic raise_registered(int host, string label);
    bit done_before;
    bit fatal_before;
    @(negedge clk);
    done_before  = host_port_rst_done[host];
    fatal_before = host_fatal[host];
    port_rst[host] = 1'b1;
    @(negedge clk);
    if (host_port_rst_done[host] != done_before || host_fatal[host] != fatal_before) begin
      tb_error($sformatf("%s: host %0d done %0d fatal %0d in the cycle after the input rose, was %0d %0d",
                         label, host, host_port_rst_done[host], host_fatal[host], done_before,
                         fatal_before));
    end else begin
      tb_pass();
    end
    @(negedge clk);
    if (host_port_rst_done[host] || host_fatal[host]) begin
      tb_error($sformatf("%s: host %0d done %0d fatal %0d two cycles after the input rose", label,
                         host, host_port_rst_done[host], host_fatal[host]));
    end else begin
      tb_pass();
    end
    while (!prst_active[host]) @(negedge clk);
  endtask

  // Done must be seen at least one cycle before the first fresh credit
  function automatic void check_done_first(int host, string label);
    if (prst_done_cycle[host] < 0 || prst_exit_cycle[host] < 0) begin
      tb_error($sformatf("%s: host %0d done at %0d, first credit at %0d", label, host,
                         prst_done_cycle[host], prst_exit_cycle[host]));
    end else if (prst_done_cycle[host] >= prst_exit_cycle[host]) begin
      tb_error($sformatf("%s: host %0d done at cycle %0d, not before the first credit at %0d",
                         label, host, prst_done_cycle[host], prst_exit_cycle[host]));
    end else begin
      tb_pass();
    end
  endfunction

  // Port reset input timing: a reset from a running port, a second one while done is still
  // high, and one from the fatal state. Each holds the input for a random time or to done.
  task automatic test_prst_timing();
    int victim = rng_below(rng, NumHosts);
    string label;
    random_memory(70);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    for (int h = 0; h < NumHosts; h++) miss_pct[h] = 0;
    run_cycles(1500);
    for (int round = 0; round < 3; round++) begin
      label = $sformatf("prst_timing round %0d", round);
      if (round == 2) begin
        expect_fatal[victim] = 1'b1;
        push_violation(victim, 3'(3 + rng_below(rng, 5)), any_addr(), '1, AnyTag, 1'b0, 1'b0);
        while (!fatal_seen[victim] && dir_q[victim].size() > 0) run_cycles(1);
        run_cycles(FatalLimit);
        if (!fatal_seen[victim]) tb_error($sformatf("%s: host %0d not fatal", label, victim));
        dir_q[victim].delete();
        run_cycles(rng_below(rng, 200));
      end
      $display("[%0d] %s: host %0d, done %0d, fatal %0d", cycle, label, victim,
               host_port_rst_done[victim], host_fatal[victim]);
      raise_registered(victim, label);
      expect_fatal[victim] = 1'b0;
      push_first(victim);
      if (round == 1) hold_until_done(victim);
      else lower_port_reset(victim, rng_below(rng, 40));
      wait_port_back(victim);
      check_retire(victim, label);
      check_done_first(victim, label);
      check_first_request(victim, label);
      run_cycles(500 + rng_below(rng, 500));
    end
    drain();
  endtask

  // rst_ni in mid-traffic with a request and an APB access in the first cycle after release
  task automatic test_rst_first();
    apb_op_t op;
    longint first_edge;
    random_memory(60);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    for (int round = 0; round < 2; round++) begin
      run_cycles(2000 + longint'(rng_below(rng, 500)));
      $display("[%0d] rst_first: asserting rst_ni with %0d requests outstanding", cycle,
               total_outstanding());
      @(negedge clk);
      reset_count++;
      rst_ni = 1'b0;
      @(negedge clk);
      for (int h = 0; h < NumHosts; h++) push_first(h);
      op = '{check: ApbRandom, default: '0};
      op.write = 1'b0;
      op.addr = RegId;
      op.check = ApbReadId;
      apb_q.delete();
      apb_q.push_back(op);
      apb_at_release = 1'b1;
      repeat (3 + rng_below(rng, 20)) @(negedge clk);
      rst_ni = 1'b1;
      @(posedge clk);
      first_edge = cycle;
      $display("[%0d] rst_first: released", cycle);
      run_cycles(4);
      if (apb_setup_cycle != first_edge || apb_busy) begin
        tb_error($sformatf("rst_first: APB setup at cycle %0d, release edge %0d, busy %0d",
                           apb_setup_cycle, first_edge, apb_busy));
      end else begin
        tb_pass();
      end
      run_cycles(PartitionLoadCycles + 200);
      for (int h = 0; h < NumHosts; h++) check_first_request(h, "rst_first");
    end
    drain();
  endtask

  // Reset a port that holds no entry while the others keep their traffic. The settle time
  // lets the last tracker frees of the port's answered requests arrive first.
  task automatic idle_port_reset(int host, string label);
    longint others = others_responses(host);
    gen_en[host] = 1'b0;
    wait_host_idle(host);
    run_cycles(100);
    $display("[%0d] %s: idle reset of host %0d", cycle, label, host);
    raise_port_reset(host);
    if (prst_old[host] != 0) begin
      tb_error($sformatf("%s: host %0d had %0d requests outstanding at its idle reset", label, host,
                         prst_old[host]));
    end
    push_first(host);
    lower_port_reset(host, 1 + rng_below(rng, 60));
    wait_port_back(host);
    check_retire(host, label);
    check_first_request(host, label);
    if (others_responses(host) == others) begin
      tb_error($sformatf("%s: other hosts made no progress while host %0d reset", label, host));
    end
    wait_host_idle(host);
    gen_en[host] = 1'b1;
  endtask

  // Reset every port in turn in one mode under random traffic, then one idle port
  task automatic test_prst_each(bit drain_mode);
    longint others;
    string label = drain_mode ? "prst_drain" : "prst_abort";
    random_memory(70);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    set_mode_all(drain_mode);
    run_cycles(1500);
    for (int h = 0; h < NumHosts; h++) begin
      others = others_responses(h);
      raise_port_reset(h);
      push_first(h);
      lower_port_reset(h, 1 + rng_below(rng, 60));
      wait_port_back(h);
      check_retire(h, label);
      check_first_request(h, label);
      if (others_responses(h) == others) begin
        tb_error($sformatf("%s: other hosts made no progress while host %0d reset", label, h));
      end
      run_cycles(800 + rng_below(rng, 400));
    end
    idle_port_reset(rng_below(rng, NumHosts), label);
    run_cycles(500);
    drain();
  endtask

  // A 20-cycle pulse under slow memory, so old work is still at AXI when the pulse ends, then
  // every old tag reused at once
  task automatic test_prst_pulse();
    int victim = rng_below(rng, NumHosts);
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 150;
      wr_latency[s] = 60;
      latency_jitter[s] = 60;
    end
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    issue_pct[victim] = 100;
    credit_pct[victim] = 100;
    miss_pct[victim] = 0;
    run_cycles(2000);
    for (int round = 0; round < 2; round++) begin
      raise_port_reset(victim);
      gen_en[victim] = 1'b0;
      if (prst_old[victim] == 0) tb_error("prst_pulse: nothing outstanding at the reset");
      reuse_old_tags(victim);
      lower_port_reset(victim, 19);
      wait_port_back(victim);
      check_retire(victim, "prst_pulse");
      check_first_request(victim, "prst_pulse");
      wait_host_idle(victim);
      gen_en[victim] = 1'b1;
      run_cycles(1500);
    end
    drain();
  endtask

  // Port reset started through HOST_CTRL
  task automatic test_prst_reg();
    int victim = rng_below(rng, NumHosts);
    longint start;
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 120;
      latency_jitter[s] = 40;
    end
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    issue_pct[victim] = 100;
    credit_pct[victim] = 100;
    run_cycles(PartitionLoadCycles + 1500);

    // Request the reset and wait until the host link sees it, so the old tags are known
    $display("[%0d] prst_reg: HOST_CTRL[%0d] reset request", cycle, victim);
    apb_write(host_ctrl_addr(victim), host_ctrl_value(victim, 1'b1));
    apb_commit_settings();
    wait_apb_idle();
    start = cycle;
    while (!prst_active[victim] && cycle - start < RegResetLimit) run_cycles(1);
    if (!prst_active[victim]) begin
      tb_error("prst_reg: the register did not start a port reset");
    end else begin
      // Clear the request before the reset is done
      gen_en[victim] = 1'b0;
      reuse_old_tags(victim);
      if (prst_old[victim] == 0) tb_error("prst_reg: nothing outstanding at the reset");
      run_cycles(20);
      apb_write(host_ctrl_addr(victim), host_ctrl_value(victim, 1'b0));
      apb_commit_settings();
      wait_apb_idle();
      wait_port_back(victim);
      check_retire(victim, "prst_reg");
      check_first_request(victim, "prst_reg");
    end
    wait_host_idle(victim);
    drain();
  endtask

  // Partial writes in flight on lines with a correctable error and on clean lines when the port
  // is reset or turns fatal. Afterwards every line must read as one of the versions the model
  // allows (old or merged), new writes to it must complete, and at the end the stored words
  // must match. A merge of an uncorrected line under a valid code matches neither version once
  // the fault is removed. This covers lines with a correctable error only, and
  // test_prst_rmw_degraded runs the same resets on a rank with a failed device.
  task automatic test_prst_rmw(rmw_case_e kind);
    int victim = rng_below(rng, NumHosts);
    int rank = victim / 2;
    logic [HF_HOST_LINE_W-1:0] lines[$];
    string label = kind == RmwAbort ? "prst_rmw_abort" :
                   kind == RmwDrain ? "prst_rmw_drain" : "prst_rmw_fatal";
    int multi = 0;
    int subch;
    longint sub_line_index;

    // Correctable lines on subchannels 1 and 5, clean lines on subchannel 2
    hf_model_set_fault(1, rank, 3, FaultXor, longint'(rng_next(rng) | 64'h1));
    hf_model_set_fault(5, rank, 8, FaultXor, longint'(rng_next(rng) | 64'h1));
    for (int i = 0; i < 24; i++) lines.push_back(any_line(1));
    for (int i = 0; i < 24; i++) lines.push_back(any_line(5));
    for (int i = 0; i < 16; i++) lines.push_back(any_line(2));
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 120;
      wr_latency[s] = 40;
      latency_jitter[s] = 40;
    end
    rt_settings.port_rst_drain[victim] = kind == RmwDrain;
    apply_settings();
    for (int h = 0; h < NumHosts; h++) begin
      if (h != victim) begin
        random_traffic(h);
        issue_pct[h] = 30;
      end
    end
    credit_pct[victim] = 100;
    run_cycles(PartitionLoadCycles + 200);

    // Give half the lines known contents first
    foreach (lines[i]) if (i % 2 == 0) push(victim, HF_OP_WR, lines[i]);
    wait_host_idle(victim);

    // Partial writes, some lines twice
    foreach (lines[i]) begin
      push(victim, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
      if (i % 3 == 0) push(victim, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
    end
    while (outstanding[victim] < 32 && dir_q[victim].size() > 0) run_cycles(1);
    run_cycles(rng_below(rng, 40));
    $display("[%0d] %s: host %0d has %0d requests outstanding", cycle, label, victim,
             outstanding[victim]);

    // Reset the port, or turn it fatal first
    if (kind == RmwFatal) begin
      expect_fatal[victim] = 1'b1;
      push_violation(victim, 3'(3 + rng_below(rng, 5)), lines[0], '1, AnyTag, 1'b1, 1'b1);
      while (!fatal_seen[victim] && dir_q[victim].size() > 0) run_cycles(1);
      run_cycles(FatalLimit);
      if (!fatal_seen[victim]) tb_error($sformatf("%s: host %0d not fatal", label, victim));
      dir_q[victim].delete();
      run_cycles(rng_below(rng, 100));
    end
    raise_port_reset(victim);
    dir_q[victim].delete();
    expect_fatal[victim] = 1'b0;
    lower_port_reset(victim, 10);
    wait_port_back(victim);
    check_retire(victim, label);
    foreach (lines[i]) begin
      void'(hf_model_decode(victim, longint'(lines[i]), subch, sub_line_index));
      if (hf_model_versions(subch, sub_line_index) > 1) multi++;
    end
    $display("[%0d] %s: %0d of %0d lines may hold either of two or more versions", cycle, label,
             multi, lines.size());

    // Read back, merge again and read, so a stranded line lock shows as a hang
    foreach (lines[i]) begin
      push(victim, HF_OP_RD, lines[i]);
      push(victim, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
      push(victim, HF_OP_RD, lines[i]);
    end
    wait_host_idle(victim);

    // Remove the faults so old and merged contents can be told apart. Every host is idle
    // first, because a read predicted with the faults must not reach memory without them.
    drain();
    hf_model_clear_faults();
    foreach (lines[i]) push(victim, HF_OP_RD, lines[i]);
    wait_host_idle(victim);
  endtask

  // Partial writes in flight on a rank with a failed device when the port is reset in abort
  // mode, in drain mode and from the fatal state, one round each. The device is marked through
  // host reads the model follows and stays garbled, so every line of the rank needs the erasure
  // decode, and half the lines carry a stored error on a second device that only that decode
  // corrects. Each round uses lines of one extent. After the reset the victim reads and merges
  // them again, then in the default build the extent is handed to another host that does the
  // same, so a stranded line lock hangs and a merge of uncorrected bytes reads back wrong.
  task automatic test_prst_rmw_degraded();
    int victim = rng_below(rng, NumHosts);
    int other = (victim + 1 + rng_below(rng, NumHosts - 1)) % NumHosts;
    int rank = victim / 2;
    int subch = rng_below(rng, NumSubch);
    int failing = rng_below(rng, HF_DEVICES - 1);
    int second = (failing + 1 + rng_below(rng, HF_DEVICES - 1)) % HF_DEVICES;
    bit handoff = Cfg.ExtentMgrEn;
    int first_slot = victim * HF_DEFAULT_SLOTS + DegradedSlot;
    logic [HF_HOST_LINE_W-1:0] lines[$];
    logic [HF_HOST_LINE_W-1:0] other_lines[$];
    logic [HF_HOST_LINE_W-1:0] owner_lines[$];
    int owners[$];
    rmw_case_e kind;
    string label;
    longint index;
    longint line;
    int found_subch;
    int multi;
    int corrupted;

    $display("[%0d] prst_rmw_degraded: host %0d, device %0d of subch %0d rank %0d fails, second device %0d, %0s",
             cycle, victim, failing, subch, rank, second,
             handoff ? $sformatf("lines handed to host %0d", other) :
                       "no extent manager, so no other host reaches the lines");
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 120;
      wr_latency[s] = 40;
      latency_jitter[s] = 40;
    end

    // Give the other host a window over the victim's top extents
    run_cycles(PartitionLoadCycles);
    if (handoff) set_window(other, 1, DegradedBase, DegradedSlots * NumSubch, 3, first_slot);

    // Mark the device with no other traffic, so no demand scrub races the marking
    err_setup(DegradedThreshold);
    mark_device(victim, subch, rank, failing, 8);
    for (int h = 0; h < NumHosts; h++) begin
      if (h != victim) begin
        random_traffic(h);
        issue_pct[h] = 30;
      end
    end
    credit_pct[victim] = 100;

    for (int round = 0; round < 3; round++) begin
      kind = round == 0 ? RmwAbort : round == 1 ? RmwDrain : RmwFatal;
      label = $sformatf("prst_rmw_degraded %0s", kind == RmwAbort ? "abort" :
                        kind == RmwDrain ? "drain" : "fatal");
      rt_settings.port_rst_drain[victim] = kind == RmwDrain;
      apply_settings();

      // Lines of one extent of the victim on the degraded rank
      lines.delete();
      other_lines.delete();
      for (int i = 0; i < DegradedLines; i++) begin
        index = (longint'(round) << HF_EXT_LINE_W) + longint'(rng_next(rng) & 64'h3f_ffff);
        lines.push_back(host_addr(subch, (longint'(DegradedSlot) << HF_EXT_LINE_W) + index));
        other_lines.push_back(HF_HOST_LINE_W'(longint'(DegradedBase) << HF_EXT_LINE_W) +
                              host_addr(subch, index));
        void'(hf_model_decode(victim, longint'(lines[i]), found_subch, line));
        if (found_subch != subch || line >> 30 != longint'(rank)) begin
          tb_error($sformatf("%s: line 0x%010x decodes to subch %0d line 0x%08x", label, lines[i],
                             found_subch, line));
        end
      end

      // Give half the lines known contents, then a stored error on the second device
      foreach (lines[i]) if (i % 2 == 0) push(victim, HF_OP_WR, lines[i]);
      wait_host_idle(victim);
      corrupted = 0;
      foreach (lines[i]) begin
        if (i % 4 < 2) begin
          hf_model_corrupt(subch, sub_line(victim, lines[i]), second, symbol_pattern(
                           1 + rng_below(rng, 4)));
          corrupted++;
        end
      end

      // Partial writes, some lines twice
      foreach (lines[i]) begin
        push(victim, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
        if (i % 3 == 0) push(victim, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
      end
      while (outstanding[victim] < 32 && dir_q[victim].size() > 0) run_cycles(1);
      run_cycles(rng_below(rng, 40));
      $display("[%0d] %s: host %0d has %0d requests outstanding, %0d of %0d lines with a second bad device",
               cycle, label, victim, outstanding[victim], corrupted, lines.size());

      // Reset the port, or turn it fatal first
      if (kind == RmwFatal) begin
        expect_fatal[victim] = 1'b1;
        push_violation(victim, 3'(3 + rng_below(rng, 5)), lines[0], '1, AnyTag, 1'b1, 1'b1);
        while (!fatal_seen[victim] && dir_q[victim].size() > 0) run_cycles(1);
        run_cycles(FatalLimit);
        if (!fatal_seen[victim]) tb_error($sformatf("%s: host %0d not fatal", label, victim));
        dir_q[victim].delete();
        run_cycles(rng_below(rng, 100));
      end
      raise_port_reset(victim);
      dir_q[victim].delete();
      expect_fatal[victim] = 1'b0;
      lower_port_reset(victim, 10);
      wait_port_back(victim);
      check_retire(victim, label);
      multi = 0;
      foreach (lines[i]) begin
        if (hf_model_versions(subch, sub_line(victim, lines[i])) > 1) multi++;
      end
      $display("[%0d] %s: %0d of %0d lines may hold either of two or more versions", cycle, label,
               multi, lines.size());

      // Read back, merge again and read, so a stranded line lock shows as a hang
      foreach (lines[i]) begin
        push(victim, HF_OP_RD, lines[i]);
        push(victim, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
        push(victim, HF_OP_RD, lines[i]);
      end
      wait_host_idle(victim);

      // Hand the extent to the other host, which reads and merges the same lines
      if (handoff) begin
        gen_en[other] = 1'b0;
        wait_host_idle(other);
        ext_command(HF_EXT_RELEASE, extent_of(subch, sub_line(victim, lines[0])), 0, '0);
        ext_command(HF_EXT_ADD, extent_of(subch, sub_line(victim, lines[0])), other, '0);
        foreach (other_lines[i]) begin
          push(other, HF_OP_RD, other_lines[i]);
          push(other, HF_OP_WR_PTL, other_lines[i], rng_next(rng) | 64'h1);
          push(other, HF_OP_RD, other_lines[i]);
        end
        wait_host_idle(other);
        gen_en[other] = 1'b1;
        $display("[%0d] %s: host %0d read and merged the %0d lines again", cycle, label, other,
                 other_lines.size());
      end
      foreach (lines[i]) begin
        owner_lines.push_back(handoff ? other_lines[i] : lines[i]);
        owners.push_back(handoff ? other : victim);
      end
      run_cycles(500);
    end

    // Remove the faults so old and merged contents can be told apart. Every host is idle
    // first, because a read predicted with the faults must not reach memory without them.
    drain();
    hf_model_clear_faults();
    foreach (owner_lines[i]) push(owners[i], HF_OP_RD, owner_lines[i]);
    wait_idle();
    check_rank(subch, rank);
  endtask

  // Each protocol error under traffic, then a port reset and checked traffic on that port
  task automatic test_fatal_reset(proto_case_e kind);
    int victim = rng_below(rng, NumHosts);
    int zero_run = 0;
    longint start;
    longint count_before;
    proto_start(victim);
    case (kind)
      ProtoTag: begin
        wait_host_idle(victim);
        for (int s = 0; s < NumSubch; s++) rd_latency[s] = 200;
        push(victim, HF_OP_RD, any_addr());
        push_violation(victim, HF_OP_RD, any_addr(), '0, ReuseTag, 1'b0, 1'b0);
      end
      ProtoOpcode: begin
        push_violation(victim, 3'(3 + rng_below(rng, 5)), any_addr(), '1, AnyTag, 1'b0, 1'b0);
      end
      ProtoMask: begin
        push_violation(victim, HF_OP_WR, any_addr(), rng_next(rng) & ~64'h1, AnyTag, 1'b0, 1'b0);
      end
      ProtoCredit: begin
        for (int h = 0; h < NumHosts; h++) subch_mask[h] = '1 << 1;
        wait_host_idle(victim);
        ar_ready_pct[0] = 0;
        for (int i = 0; i < 64; i++) push(victim, HF_OP_RD, any_line(0));
        start = cycle;
        while (zero_run < 50 && cycle - start < 5000) begin
          run_cycles(1);
          zero_run = (credits_held[victim] == 0) ? zero_run + 1 : 0;
        end
        push_violation(victim, HF_OP_RD, any_line(1), '0, AnyTag, 1'b1, 1'b1);
      end
      default: begin
        credit_pct[victim] = 100;
        start = cycle;
        while (rsp_given[victim] < RspCreditMax && cycle - start < 5000) run_cycles(1);
        credit_extra[victim] = 1'b1;
      end
    endcase

    // Wait for the fatal state and let the others run on
    start = cycle;
    while (!fatal_seen[victim] && cycle - start < 5000) run_cycles(1);
    if (!fatal_seen[victim]) begin
      tb_error($sformatf("host %0d not fatal after the violation", victim));
    end else begin
      $display("[%0d] host %0d fatal %0d cycles after the violation", cycle, victim,
               fatal_cycle[victim] - violation_cycle[victim]);
      tb_pass();
    end
    dir_q[victim].delete();
    credit_extra[victim] = 1'b0;
    random_memory(70);
    for (int h = 0; h < NumHosts; h++) subch_mask[h] = '1;
    run_cycles(1000);
    if (!host_fatal[victim]) tb_error($sformatf("host %0d left the fatal state on its own", victim));

    // Leave the fatal state through a port reset
    raise_port_reset(victim);
    expect_fatal[victim] = 1'b0;
    push_first(victim);
    lower_port_reset(victim, 10 + rng_below(rng, 40));
    wait_port_back(victim);
    check_retire(victim, "fatal");
    check_first_request(victim, "fatal");
    if (host_fatal[victim]) tb_error($sformatf("host %0d still fatal after its port reset", victim));

    // Normal traffic on the port again
    count_before = rsp_count[victim];
    random_traffic(victim);
    miss_pct[victim] = 0;
    credit_pct[victim] = 100;
    run_cycles(3000);
    drain();
    if (rsp_count[victim] - count_before < 100) begin
      tb_error($sformatf("host %0d got only %0d responses after its port reset", victim,
                         rsp_count[victim] - count_before));
    end else begin
      $display("[%0d] host %0d: %0d checked responses after its port reset", cycle, victim,
               rsp_count[victim] - count_before);
      tb_pass();
    end
  endtask

  // Full traffic as in the throughput test
  function automatic void full_traffic();
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 80;
      wr_latency[s] = 20;
      latency_jitter[s] = 0;
      ar_ready_pct[s] = 100;
      aw_ready_pct[s] = 100;
      w_ready_pct[s] = 100;
    end
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = 1'b1;
      issue_pct[h] = 100;
      rd_pct[h] = 67;
      ptl_pct[h] = 0;
      poison_pct[h] = 0;
      miss_pct[h] = 0;
      hot_pct[h] = 0;
      credit_pct[h] = 100;
      credit_hold[h] = 1'b0;
    end
  endfunction

  // One pass from rst_ni on with the same seeds every time, recording each host's response
  // count per cycle. With the reset the victim's input is raised after the warm-up and held
  // until done.
  task automatic target_pass(int victim, bit with_reset, ref longint curve[NumHosts][$],
                             output longint start);
    drain();
    full_traffic();
    reset_count = TargetResetBase;
    apply_reset(ResetCycles);

    // Turn sparing off again after the reset, so a marked device leaves its rank as it is
    if (Cfg.SparingEn) begin
      apb_write(HF_APB_ADDR_W'(reg_offset("SPARE_CTRL")), '0);
      apb_commit_settings();
      wait_apb_idle();
    end
    @(posedge clk);
    start = cycle;
    for (int h = 0; h < NumHosts; h++) curve[h].delete();
    for (longint i = 0; i < TargetWarmup + TargetSpan; i++) begin
      for (int h = 0; h < NumHosts; h++) curve[h].push_back(rsp_count[h]);
      if (i == TargetWarmup && with_reset) begin
        @(negedge clk);
        port_rst[victim] = 1'b1;
      end
      if (with_reset && port_rst[victim] &&
          (prst_done_cycle[victim] >= 0 || i > TargetWarmup + 2 * RetireTarget)) begin
        @(negedge clk);
        port_rst[victim] = 1'b0;
      end
      run_cycles(1);
    end
    if (with_reset) wait_port_back(victim);
  endtask

  // Retirement time and the other hosts' throughput during the reset against the same window
  // of a pass without it
  task automatic test_prst_target(target_case_e kind);
    int victim = rng_below(rng, NumHosts);
    string label = kind == TargetAbort ? "prst_target_abort" :
                   kind == TargetDrain ? "prst_target_drain" : "prst_target_low";
    longint curve_ref[NumHosts][$];
    longint curve_rst[NumHosts][$];
    longint start_ref;
    longint start_rst;
    longint first;
    longint last;
    longint retire;
    longint sum_ref = 0;
    longint sum_rst = 0;
    real tput_ref;
    real tput_rst;
    real drop;

    // The lowest-weight host resets in drain mode while its rank has a garbled device
    hf_model_set_spare(0, int'(HF_RANK_LINE_W'('1)));
    rt_settings.port_rst_drain[victim] = kind != TargetAbort;
    if (kind == TargetLowWeight) begin
      for (int h = 0; h < NumHosts; h++) rt_settings.qos_class[h] = (h == victim) ? 2'd0 : 2'd3;
      for (int s = 0; s < NumSubch; s++) begin
        hf_model_set_fault(s, victim / 2, 1 + s % 8, FaultXor, longint'(rng_next(rng) | 64'h1));
      end
    end
    apply_settings();
    $display("[%0d] %s: host %0d, %0s mode", cycle, label, victim,
             kind == TargetAbort ? "abort" : "drain");

    target_pass(victim, 1'b0, curve_ref, start_ref);
    $display("[%0d] %s: reference pass done", cycle, label);
    target_pass(victim, 1'b1, curve_rst, start_rst);

    // Window from the request to done, or the target's length if done never came
    retire = retire_cycles(victim);
    first = prst_req_cycle[victim] - start_rst;
    last = first + ((retire >= 0) ? retire : RetireTarget);
    if (first < 0 || last >= TargetWarmup + TargetSpan || last <= first) begin
      tb_error($sformatf("%s: reset window %0d to %0d outside the recorded pass", label, first, last
               ));
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (h == victim) continue;
        sum_ref += curve_ref[h][last] - curve_ref[h][first];
        sum_rst += curve_rst[h][last] - curve_rst[h][first];
      end
      tput_ref = real'(sum_ref) / real'(last - first);
      tput_rst = real'(sum_rst) / real'(last - first);
      drop = (tput_ref > 0.0) ? 1.0 - tput_rst / tput_ref : 1.0;
      $display("%s: host %0d retired %0d outstanding requests in %0d cycles (target %0d), make test-top",
               label, victim, prst_old[victim], retire, RetireTarget);
      $display("%s: other hosts %.3f responses per cycle without the reset, %.3f with it, drop %.1f%% (limit %.0f%%), make test-top",
               label, tput_ref, tput_rst, 100.0 * drop, 100.0 * ResetDropLimit);
      if (drop > ResetDropLimit) begin
        tb_error($sformatf("%s: other hosts lost %.1f%% of their throughput", label, 100.0 * drop));
      end else begin
        tb_pass();
      end
    end
    check_retire(victim, label);
    check_first_request(victim, label);
    drain();
  endtask

  // The requirements' corner case: a port reset while 200 of the port's reads need correction.
  // Every line of the victim's rank has a garbled device, so with the corrector built each of
  // these reads queues for it, and the reset must retire them within the target with no old
  // read answered afterwards. Until the corrector is built the fast check returns those lines
  // poisoned, so this runs the retirement path without the corrector's queue.
  task automatic test_prst_corrector();
    int victim = rng_below(rng, NumHosts);
    longint start;
    int most = 0;
    full_traffic();
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 300;
      latency_jitter[s] = 20;
      hf_model_set_fault(s, victim / 2, 5, FaultXor, longint'(rng_next(rng) | 64'h1));
    end
    // Load the other hosts lightly, because every host holds only its share of
    // a subchannel's contexts and 300-cycle reads keep them busy
    for (int h = 0; h < NumHosts; h++) issue_pct[h] = (h == victim) ? 100 : 25;
    rd_pct[victim] = 100;
    set_mode_all(1'b0);
    run_cycles(PartitionLoadCycles + 500);

    // Reset once the victim has enough reads outstanding
    start = cycle;
    while (outstanding[victim] < CorrectorReads && cycle - start < 5000) begin
      run_cycles(1);
      if (outstanding[victim] > most) most = outstanding[victim];
    end
    if (outstanding[victim] < CorrectorReads) begin
      tb_error($sformatf("prst_corrector: host %0d reached only %0d reads outstanding", victim, most
               ));
    end
    raise_port_reset(victim);
    gen_en[victim] = 1'b0;
    reuse_old_tags(victim);
    hold_until_done(victim);
    wait_port_back(victim);
    $display("prst_corrector: host %0d retired %0d reads in %0d cycles (target %0d), make test-top",
             victim, prst_old[victim], retire_cycles(victim), RetireTarget);
    check_retire(victim, "prst_corrector");
    check_first_request(victim, "prst_corrector");
    wait_host_idle(victim);
    drain();
  endtask
