// Random test of every mechanism at once

  localparam longint MixCycles = 30000;
  localparam longint MixStep = 64;
  localparam int MixSingleRanks = 6;
  localparam int MixThreshold = 16;
  localparam longint MixMarkLimit = 20000;
  localparam longint MixSpareWait = 60000;
  localparam longint MixPortWait = 20000;
  localparam int MixHotLines = 10;
  localparam int MixHotMax = 48;
  localparam longint MixQuiet = 2500;
  localparam int MixWindowCommits = 2;

  // Roles of the ranks. The device of the failing rank is marked under traffic, so until the
  // marking every rank must be free of correctable errors (a low threshold would mark any
  // device that reports some), and afterwards no other rank may carry errors whose decode
  // differs between the normal and the degraded layout. A device fault that changes while
  // reads are in flight must keep those reads correctable, so a rank with such a fault takes
  // no other error, and stored errors and injection go to the remaining ranks.
  typedef enum int {
    MixClean,
    MixFailing,
    MixDouble,
    MixInject,
    MixSingle
  } mix_role_e;

  mix_role_e mix_role[NumSubch][HF_RANKS];
  int mix_fail_subch;
  int mix_fail_rank;
  int mix_fail_device;
  longint mix_fail_pattern;
  int mix_double_subch;
  int mix_double_rank;
  int mix_double_device[2];
  longint mix_double_pattern[2];
  int mix_inject_subch;
  int mix_inject_rank;
  bit mix_inject_armed = 1'b0;
  int mix_single_device[NumSubch][HF_RANKS];
  int mix_single_mode[NumSubch][HF_RANKS];
  longint mix_single_pattern[NumSubch][HF_RANKS];

  // Run state
  logic [63:0] mix_rng = 64'h1;
  bit mix_on = 1'b0;
  bit mix_marked = 1'b0;
  bit mix_fault_on = 1'b0;
  longint mix_mark_start = 0;
  bit mix_stop = 1'b0;
  bit mix_port_done = 1'b0;
  bit mix_port_busy[NumHosts];
  bit mix_gran_4k[NumHosts];
  int mix_spare_limit = 0;
  longint mix_spare_last = 0;
  bit mix_spare_done = 1'b0;
  int mix_spare_order_errors = 0;
  int mix_patrol_interval = 16;
  longint mix_hot_hits = 0;
  longint mix_commit_seen = 0;
  longint mix_commit_cycle = 0;
  int mix_fault_turn = 0;

  // Mechanisms exercised, in the order they were first seen
  int mix_count[string];
  string mix_names[$];

  function automatic void mix_note(string name, int amount = 1);
    if (!mix_count.exists(name)) begin
      mix_count[name] = 0;
      mix_names.push_back(name);
    end
    mix_count[name] += amount;
  endfunction

  // Count requests to the hosts' hot lines
  always @(posedge clk) begin
    if (rst_ni && mix_on) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (host_req_valid[h]) begin
          foreach (hot_lines[h][i]) begin
            if (hot_lines[h][i] == host_req[h].addr) begin
              mix_hot_hits++;
              break;
            end
          end
        end
      end
    end
  end

  // Note the cycle of the last commit
  always @(posedge clk) begin
    if (commit_count != mix_commit_seen) begin
      mix_commit_seen  = commit_count;
      mix_commit_cycle = cycle;
    end
  end

  // Trace the accesses of one line on the AXI ports (+trace_subch and +trace_line), and every
  // write error response
  int trace_subch = -1;
  longint trace_line = -1;
  initial begin
    void'($value$plusargs("trace_subch=%d", trace_subch));
    void'($value$plusargs("trace_line=%h", trace_line));
  end

  always @(posedge clk) begin
    if (rst_ni && mix_on) begin
      for (int s = 0; s < NumSubch; s++) begin
        if (axi_b_valid[s] && axi_b_ready[s] && axi_b[s].resp != HF_AXI_OKAY) begin
          $display("[%0d] trace: subch %0d write id %0d to line 0x%08x answered with an error",
                   cycle, s, axi_b[s].id, mon_wr_key[s][axi_b[s].id] & 64'hffff_ffff);
        end
        if (s != trace_subch) continue;
        if (axi_ar_valid[s] && axi_ar_ready[s] &&
            longint'(axi_ar[s].addr[HF_AXI_ADDR_W-1:6]) == trace_line) begin
          $display("[%0d] trace: subch %0d AR id %0d", cycle, s, axi_ar[s].id);
        end
        if (axi_aw_valid[s] && axi_aw_ready[s] &&
            longint'(axi_aw[s].addr[HF_AXI_ADDR_W-1:6]) == trace_line) begin
          $display("[%0d] trace: subch %0d AW id %0d", cycle, s, axi_aw[s].id);
        end
        if (axi_b_valid[s] && axi_b_ready[s] &&
            mon_wr_key[s][axi_b[s].id] == mon_key(s, trace_line)) begin
          $display("[%0d] trace: subch %0d B id %0d resp %0d", cycle, s, axi_b[s].id,
                   axi_b[s].resp);
        end
      end
    end
  end

  // Setup

  function automatic void mix_pick_roles();
    int subch;
    int rank;
    int placed = 0;
    for (int s = 0; s < NumSubch; s++) begin
      for (int r = 0; r < HF_RANKS; r++) begin
        mix_role[s][r] = MixClean;
        mix_single_device[s][r] = -1;
        mix_single_mode[s][r] = FaultXor;
        mix_single_pattern[s][r] = 0;
      end
    end
    mix_fail_subch = rng_below(mix_rng, NumSubch);
    mix_fail_rank = rng_below(mix_rng, HF_RANKS);
    mix_fail_device = rng_below(mix_rng, HF_DEVICES);
    mix_fail_pattern = longint'(rng_next(mix_rng));
    mix_role[mix_fail_subch][mix_fail_rank] = MixFailing;
    do begin
      mix_double_subch = rng_below(mix_rng, NumSubch);
      mix_double_rank  = rng_below(mix_rng, HF_RANKS);
    end while (mix_role[mix_double_subch][mix_double_rank] != MixClean);
    mix_role[mix_double_subch][mix_double_rank] = MixDouble;
    mix_double_device[0] = rng_below(mix_rng, HF_DEVICES);
    mix_double_device[1] = (mix_double_device[0] + 1 + rng_below(mix_rng, HF_DEVICES - 1)) %
        HF_DEVICES;
    mix_double_pattern[0] = longint'(rng_next(mix_rng));
    mix_double_pattern[1] = symbol_pattern(8);
    do begin
      mix_inject_subch = rng_below(mix_rng, NumSubch);
      mix_inject_rank  = rng_below(mix_rng, HF_RANKS);
    end while (mix_role[mix_inject_subch][mix_inject_rank] != MixClean);
    mix_role[mix_inject_subch][mix_inject_rank] = MixInject;
    while (placed < MixSingleRanks) begin
      subch = rng_below(mix_rng, NumSubch);
      rank  = rng_below(mix_rng, HF_RANKS);
      if (mix_role[subch][rank] != MixClean) continue;
      mix_role[subch][rank] = MixSingle;
      placed++;
    end
    $display("[%0d] %s: failing device %0d of subch %0d rank %0d, two bad devices %0d and %0d in subch %0d rank %0d, injection into subch %0d rank %0d",
             cycle, test_name, mix_fail_device, mix_fail_subch, mix_fail_rank,
             mix_double_device[0], mix_double_device[1], mix_double_subch, mix_double_rank,
             mix_inject_subch, mix_inject_rank);
  endfunction

  // Give the model every device fault that is active now
  function automatic void mix_faults_apply();
    hf_model_clear_faults();
    hf_model_set_fault(mix_double_subch, mix_double_rank, mix_double_device[0], FaultGarbage,
                       mix_double_pattern[0]);
    hf_model_set_fault(mix_double_subch, mix_double_rank, mix_double_device[1], FaultXor,
                       mix_double_pattern[1]);
    if (mix_fault_on) begin
      hf_model_set_fault(mix_fail_subch, mix_fail_rank, mix_fail_device, FaultGarbage,
                         mix_fail_pattern);
    end
    for (int s = 0; s < NumSubch; s++) begin
      for (int r = 0; r < HF_RANKS; r++) begin
        if (mix_role[s][r] == MixSingle && mix_single_device[s][r] >= 0) begin
          hf_model_set_fault(s, r, mix_single_device[s][r], mix_single_mode[s][r],
                             mix_single_pattern[s][r]);
        end
      end
    end
  endfunction

  // Address of host on one subchannel under the map the model holds now
  function automatic bit mix_line_of(int host, int subch, output logic [HF_HOST_LINE_W-1:0] addr,
                                     output longint line);
    int found_subch;
    for (int i = 0; i < 200; i++) begin
      addr = mix_gran_4k[host] ? any_line(subch) : any_addr();
      if (hf_model_decode(host, longint'(addr), found_subch, line) != 0) continue;
      if (found_subch == subch) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hot lines in the host's own window, then a few probes of the pool extents
  function automatic void mix_hot_setup(int host);
    hot_lines[host].delete();
    for (int i = 0; i < MixHotLines; i++) hot_lines[host].push_back(any_addr());
    if (host < NumHosts - 1) begin
      for (int i = 0; i < 4; i++) hot_lines[host].push_back(pool_addr(i * 2, host, i));
    end else begin
      for (int i = 0; i < NumSubch * PoolSlots; i += 3) begin
        hot_lines[host].push_back(pool_addr(i / PoolSlots, i % PoolSlots, 7));
      end
    end
  endfunction

  // AXI read and write errors on hot lines outside the failing rank
  function automatic void mix_resp_errors();
    int host;
    int subch;
    int placed = 0;
    logic [HF_HOST_LINE_W-1:0] addr;
    while (placed < 4) begin
      host  = rng_below(mix_rng, NumHosts);
      subch = rng_below(mix_rng, NumSubch);
      if (mix_role[subch][host/2] == MixFailing) continue;
      addr = any_line(subch);
      hf_model_set_resp_err(subch, sub_line(host, addr), placed < 2, placed >= 2);
      hot_lines[host].push_back(addr);
      $display("[%0d] %s: host %0d line 0x%08x of subch %0d answers %0s with SLVERR", cycle,
               test_name, host, sub_line(host, addr), subch, placed < 2 ? "reads" : "writes");
      placed++;
    end
    mix_note("AXI error lines", placed);
  endfunction

  task automatic mix_setup();
    mix_rng = rng_seed(seed, 77);
    for (int h = 0; h < NumHosts; h++) begin
      mix_port_busy[h] = 1'b0;
      mix_gran_4k[h] = 1'b1;
    end
    $display("[%0d] %s: %0s build%0s", cycle, test_name, Cfg.ScrubEn ? "default" : "minimal",
             (Cfg.ScrubEn && Cfg.SparingEn && Cfg.ExtentMgrEn) ? ", every mechanism" : "");
    if (!Cfg.ExtentMgrEn) $display("%s: skipping extent add, share and release, the build has no extent manager", test_name);
    if (!Cfg.ScrubEn) $display("%s: skipping patrol and demand scrubs, the build has no scrubber", test_name);
    if (!Cfg.SparingEn) $display("%s: skipping the sparing pass, the build has no sparing engine", test_name);
    mix_pick_roles();
    mix_faults_apply();
    random_memory(50);
    open_pool();

    // Marking off until the failing device has its fault, sparing up to the limit
    mix_spare_limit = 255 + int'(rng_below(mix_rng, 256));
    err_setup(ThresholdOff);
    if (Cfg.SparingEn) begin
      reg_write(HF_APB_ADDR_W'(reg_offset("SPARE_LIMIT")), 32'(mix_spare_limit));
      reg_write(HF_APB_ADDR_W'(reg_offset("SPARE_CTRL")), 32'h1);
      reg_write(ErrRegCommit, 32'h1);
      hf_model_set_spare(1, mix_spare_limit);
    end
    mix_note("threshold commits");
    if (Cfg.ScrubEn) begin
      mix_patrol_interval = 8 + int'(rng_below(mix_rng, 17));
      set_patrol(1'b1, mix_patrol_interval);
    end

    // Traffic of every host
    for (int h = 0; h < NumHosts; h++) begin
      random_traffic(h);
      mix_hot_setup(h);
    end
    mix_resp_errors();
    mon_start();
    mix_on = 1'b1;
  endtask

  // Port resets and fatal errors, run beside the main thread without the APB port

  function automatic int mix_free_host();
    int first = rng_below(mix_rng, NumHosts);
    int host;
    for (int i = 0; i < NumHosts; i++) begin
      host = (first + i) % NumHosts;
      if (!mix_port_busy[host] && !prst_active[host] && !fatal_seen[host]) return host;
    end
    return -1;
  endfunction

  task automatic mix_wait_back(int host);
    longint start = cycle;
    while (prst_active[host] && cycle - start < BackLimit) @(posedge clk);
    if (prst_active[host]) begin
      tb_error($sformatf("host %0d still in port reset %0d cycles after the request (done %0s)",
                         host, cycle - prst_req_cycle[host],
                         prst_done_cycle[host] < 0 ? "not seen" : "seen"));
    end
  endtask

  function automatic bit mix_drain_mode(int host);
    return (reg_active[reg_offset($sformatf("HOST_CTRL[%0d]", host))] &
            reg_const("HF_PMC_HOST_CTRL_DRAIN")) != 0;
  endfunction

  // Input pulse, input held for a while, or input held until done
  task automatic mix_input_reset(int host);
    int style = rng_below(mix_rng, 3);
    bit drain_mode;
    raise_port_reset(host);
    drain_mode = mix_drain_mode(host);
    $display("[%0d] %s: port reset of host %0d by the input in %0s mode", cycle, test_name, host,
             drain_mode ? "drain" : "abort");
    push_first(host);
    case (style)
      0: lower_port_reset(host, 0);
      1: lower_port_reset(host, 1 + rng_below(mix_rng, 300));
      default: hold_until_done(host);
    endcase
    mix_wait_back(host);
    check_retire(host, test_name);
    check_first_request(host, test_name);
    mix_note(drain_mode ? "port resets in drain mode" : "port resets in abort mode");
  endtask

  // A read followed at once by a request that reuses its tag
  function automatic void mix_push_tag_reuse(int host);
    dir_req_t read;
    dir_req_t reuse;
    read = '{default: '0};
    read.opcode = HF_OP_RD;
    read.addr = any_addr();
    read.mask = '1;
    read.data = rng_line(rng);
    read.tag = AnyTag;
    reuse = read;
    reuse.tag = ReuseTag;
    reuse.violation = 1'b1;
    reuse.ignore_credit = 1'b1;
    dir_q[host].push_front(reuse);
    dir_q[host].push_front(read);
  endfunction

  // A protocol error, some time in the fatal state, then a port reset
  task automatic mix_fatal(int host);
    int kind = rng_below(mix_rng, 4);
    string name;
    longint start;
    expect_fatal[host] = 1'b1;
    case (kind)
      0: begin
        name = "opcode";
        push_violation(host, 3'(3 + rng_below(mix_rng, 5)), any_addr(), '1, AnyTag, 1'b0, 1'b1);
      end
      1: begin
        name = "mask";
        if (rng_below(mix_rng, 2) == 0) begin
          push_violation(host, HF_OP_WR, any_addr(), rng_next(mix_rng) & ~64'h1, AnyTag, 1'b0,
                         1'b1);
        end else begin
          push_violation(host, HF_OP_WR_PTL, any_addr(), '0, AnyTag, 1'b0, 1'b1);
        end
      end
      2: begin
        name = "tag";
        mix_push_tag_reuse(host);
      end
      default: begin
        name = "response credit";
        credit_pct[host] = 100;
        start = cycle;
        while (rsp_given[host] < RspCreditMax && cycle - start < 3000) @(posedge clk);
        credit_extra[host] = 1'b1;
      end
    endcase
    $display("[%0d] %s: host %0d sends a %0s violation", cycle, test_name, host, name);

    // Wait for the fatal state
    start = cycle;
    while (!fatal_seen[host] && cycle - start < 3000) @(posedge clk);
    credit_extra[host] = 1'b0;
    dir_q[host].delete();
    if (!fatal_seen[host]) begin
      tb_error($sformatf("host %0d not fatal 3000 cycles after a %0s violation", host, name));
      expect_fatal[host] = 1'b0;
      return;
    end
    if (fatal_cycle[host] - violation_cycle[host] > FatalLimit) begin
      tb_error($sformatf("host %0d fatal %0d cycles after the violation", host,
                         fatal_cycle[host] - violation_cycle[host]));
    end else begin
      tb_pass();
    end
    repeat (100 + rng_below(mix_rng, 500)) @(posedge clk);
    if (!host_fatal[host]) tb_error($sformatf("host %0d left the fatal state on its own", host));

    // Leave it through a port reset
    raise_port_reset(host);
    expect_fatal[host] = 1'b0;
    push_first(host);
    if (rng_below(mix_rng, 2) == 0) lower_port_reset(host, 1 + rng_below(mix_rng, 40));
    else hold_until_done(host);
    mix_wait_back(host);
    check_retire(host, test_name);
    check_first_request(host, test_name);
    if (host_fatal[host]) tb_error($sformatf("host %0d still fatal after its port reset", host));
    credit_pct[host] = 20 + rng_below(mix_rng, 81);
    mix_note($sformatf("fatal errors (%0s)", name));
  endtask

  task automatic mix_port_thread();
    int host;
    while (!mix_stop) begin
      repeat (200 + rng_below(mix_rng, 800)) @(posedge clk);
      if (mix_stop) break;
      host = mix_free_host();
      if (host < 0) continue;
      mix_port_busy[host] = 1'b1;
      if (rng_below(mix_rng, 3) == 0) mix_fatal(host);
      else mix_input_reset(host);
      mix_port_busy[host] = 1'b0;
    end
    mix_port_done = 1'b1;
  endtask

  // Actions of the main thread

  task automatic mix_settings();
    for (int h = 0; h < NumHosts; h++) begin
      rt_settings.qos_class[h] = 2'(rng_below(mix_rng, 4));
      rt_settings.port_rst_drain[h] = rng_below(mix_rng, 2) == 1;
    end
    apply_settings();
    mix_note("settings commits");
  endtask

  // Port reset requested and cleared through HOST_CTRL
  task automatic mix_register_reset();
    int host = mix_free_host();
    longint start;
    if (host < 0) return;
    mix_port_busy[host] = 1'b1;
    $display("[%0d] %s: port reset of host %0d through HOST_CTRL in %0s mode", cycle, test_name,
             host, rt_settings.port_rst_drain[host] ? "drain" : "abort");
    apb_write(host_ctrl_addr(host), host_ctrl_value(host, 1'b1));
    apb_commit_settings();
    wait_apb_idle();
    start = cycle;
    while (!prst_active[host] && cycle - start < RegResetLimit) run_cycles(1);
    if (!prst_active[host]) begin
      tb_error($sformatf("HOST_CTRL[%0d] did not start a port reset", host));
    end else begin
      push_first(host);
      run_cycles(rng_below(mix_rng, 200));
    end
    apb_write(host_ctrl_addr(host), host_ctrl_value(host, 1'b0));
    apb_commit_settings();
    wait_apb_idle();
    mix_wait_back(host);
    check_retire(host, test_name);
    check_first_request(host, test_name);
    mix_port_busy[host] = 1'b0;
    mix_note("port resets through HOST_CTRL");
  endtask

  // Window 0 of some hosts switched between 4 KB and 256 B interleave. Every request in flight
  // is predicted under both maps, and a host may not use the old map after the new one. That
  // check holds for one commit at a time, because a later commit predicts the requests again,
  // so the commit is placed with no other commit in flight before or after it.
  task automatic mix_window_commit();
    logic [31:0] ctrl;
    int changed = 0;
    int first = rng_below(mix_rng, NumHosts);
    for (int h = 0; h < NumHosts; h++) begin
      if (h != first && rng_below(mix_rng, 2) == 0) continue;
      mix_gran_4k[h] = !mix_gran_4k[h];
      ctrl = (32'd3 << reg_const("HF_PMC_WIN_CTRL_WAYS_SHIFT")) |
          (32'(h * HF_DEFAULT_SLOTS) << reg_const("HF_PMC_WIN_CTRL_LOCAL_SHIFT"));
      if (mix_gran_4k[h]) ctrl |= reg_const("HF_PMC_WIN_CTRL_GRAN_4K");
      reg_write(HF_APB_ADDR_W'(reg_offset($sformatf("WIN_CTRL[%0d][0]", h))), ctrl);
      changed++;
    end
    if (changed == 0) return;
    reg_write(ErrRegCommit, 32'h1);
    $display("[%0d] %s: window 0 of %0d hosts changed, committed with %0d requests outstanding",
             cycle, test_name, changed, total_outstanding());
    mix_note("window commits");
  endtask

  // The leak period changes; the threshold stays off after the marking
  task automatic mix_leak_commit();
    logic [31:0] period = (rng_below(mix_rng, 3) == 0) ? 32'h0 : 32'(64 + rng_below(mix_rng, 4000));
    reg_write(ErrRegLeak, period);
    reg_write(ErrRegThreshold, 32'(ThresholdOff));
    reg_write(ErrRegCommit, 32'h1);
    mix_note("threshold commits");
  endtask

  // Injection on every matching write. A once-injection changes the first matching write that
  // the block encodes, and with several hosts and the scrubber writing the rank that need not be
  // the first one sent, which is all the model can take.
  task automatic mix_inject();
    int device = rng_below(mix_rng, HF_DEVICES);
    if (mix_inject_armed) begin
      push_inject(1'b0, 1'b0, mix_inject_subch, mix_inject_rank, device, 0);
      mix_inject_armed = 1'b0;
      $display("[%0d] random_all: injection into subch %0d rank %0d disarmed", cycle,
               mix_inject_subch, mix_inject_rank);
    end else begin
      push_inject(1'b1, 1'b0, mix_inject_subch, mix_inject_rank, device, symbol_pattern(
                  1 + rng_below(mix_rng, 8)));
      mix_inject_armed = 1'b1;
      mix_note("injections armed");
      $display("[%0d] random_all: injection into subch %0d rank %0d device %0d armed", cycle,
               mix_inject_subch, mix_inject_rank, device);
    end
    wait_apb_idle();
  endtask

  // One rank with a single bad device gets another fault, or none, the kinds in turn
  function automatic void mix_fault_change();
    int subch;
    int rank;
    do begin
      subch = rng_below(mix_rng, NumSubch);
      rank  = rng_below(mix_rng, HF_RANKS);
    end while (mix_role[subch][rank] != MixSingle);
    mix_single_device[subch][rank] = rng_below(mix_rng, HF_DEVICES);
    mix_fault_turn++;
    case (mix_fault_turn % 4)
      0: begin
        mix_single_mode[subch][rank] = FaultXor;
        mix_single_pattern[subch][rank] = symbol_pattern(1 + rng_below(mix_rng, 8));
        mix_note("symbol device faults");
      end
      1: begin
        mix_single_mode[subch][rank] = FaultStuck;
        mix_single_pattern[subch][rank] = longint'(rng_next(mix_rng));
        mix_note("stuck device faults");
      end
      2: begin
        mix_single_mode[subch][rank] = FaultGarbage;
        mix_single_pattern[subch][rank] = longint'(rng_next(mix_rng));
        mix_note("garbage device faults");
      end
      default: begin
        mix_single_device[subch][rank] = -1;
        mix_note("device faults removed");
      end
    endcase
    mix_faults_apply();
  endfunction

  // Stored errors on a fresh line of a rank without a device fault, then accesses of it
  function automatic void mix_corrupt();
    int subch;
    int rank;
    int host;
    logic [HF_HOST_LINE_W-1:0] addr;
    longint line;
    do begin
      subch = rng_below(mix_rng, NumSubch);
      rank  = rng_below(mix_rng, HF_RANKS);
    end while (mix_role[subch][rank] != MixClean && mix_role[subch][rank] != MixInject);
    host = 2 * rank + int'(rng_below(mix_rng, 2));
    if (prst_active[host] || fatal_seen[host] || !mix_line_of(host, subch, addr, line)) return;
    hf_model_corrupt(subch, line, rng_below(mix_rng, HF_DEVICES), symbol_pattern(
                     1 + rng_below(mix_rng, 3)));
    push(host, HF_OP_RD, addr);
    if (rng_below(mix_rng, 2) == 0) push(host, HF_OP_WR_PTL, addr, rng_next(mix_rng) | 64'h1);
    push(host, HF_OP_RD, addr);
    mix_note("stored line errors");
  endfunction

  // Stored errors ahead of the patrol pointer of a subchannel whose rank 0 allows them
  task automatic mix_corrupt_patrol();
    int subch = rng_below(mix_rng, NumSubch);
    logic [HF_APB_DATA_W-1:0] position;
    longint line;
    if (mix_role[subch][0] != MixClean && mix_role[subch][0] != MixInject) return;
    reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_POS[%0d]", subch))), position);
    line = longint'(position) + 300 + longint'(rng_below(mix_rng, 300));
    if (line >= (longint'(1) << HF_EXT_LINE_W)) return;
    hf_model_corrupt(subch, line, rng_below(mix_rng, HF_DEVICES), symbol_pattern(
                     1 + rng_below(mix_rng, 3)));
    mix_note("stored line errors ahead of the patrol");
  endtask

  function automatic void mix_drop_probes(int host, int ext);
    int subch;
    longint line;
    for (int i = hot_lines[host].size() - 1; i >= 0; i--) begin
      if (hf_model_decode(host, longint'(hot_lines[host][i]), subch, line) != 0) continue;
      if (extent_of(subch, line) == ext) hot_lines[host].delete(i);
    end
  endfunction

  function automatic void mix_add_probe(int host, logic [HF_HOST_LINE_W-1:0] addr);
    if (hot_lines[host].size() >= MixHotMax) void'(hot_lines[host].pop_front());
    hot_lines[host].push_back(addr);
  endfunction

  // A pool extent released under traffic and handed to one host or shared
  task automatic mix_extent();
    int slot = rng_below(mix_rng, NumSubch * PoolSlots);
    int subch = slot / PoolSlots;
    int k = slot % PoolSlots;
    int ext = pool_ext(subch, k);
    int owner;
    logic [7:0] share;
    ext_command(HF_EXT_RELEASE, ext, 0, '0);
    mix_note("extents released");
    if (rng_below(mix_rng, 3) == 0) begin
      do share = 8'(rng_next(mix_rng)); while ($countones(share) < 2);
      for (int h = 0; h < NumHosts; h++) begin
        if (!share[h]) continue;
        mix_drop_probes(h, ext);
        wait_ext_idle(h, ext);
      end
      ext_command(HF_EXT_SHARE, ext, 0, share);
      for (int h = 0; h < NumHosts; h++) begin
        if (share[h]) for (int i = 0; i < 2; i++) mix_add_probe(h, pool_addr(subch, k, 8 + i));
      end
      mix_note("extents shared");
    end else begin
      owner = rng_below(mix_rng, NumHosts);
      mix_drop_probes(owner, ext);
      wait_ext_idle(owner, ext);
      ext_command(HF_EXT_ADD, ext, owner, '0);
      for (int i = 0; i < 4; i++) mix_add_probe(owner, pool_addr(subch, k, i));
      mix_note("extents added");
    end
  endtask

  // Register reads checked by the register model, and pops of the event queue
  function automatic void mix_apb_reads();
    int offsets[$];
    int count = 4 + int'(rng_below(mix_rng, 8));
    foreach (reg_table[offset]) if (reg_table[offset].kind != RegWo) offsets.push_back(offset);
    for (int i = 0; i < count; i++) apb_push(1'b0, offsets[rng_below(mix_rng, offsets.size())]);
    if (rng_below(mix_rng, 2) == 0) begin
      apb_push(1'b1, reg_offset("EVQ_POP"), reg_const("HF_PMC_EVQ_POP_GO"));
      mix_note("event queue pops");
    end
    mix_note("register reads");
  endfunction

  // Failing device and sparing

  task automatic mix_fail_start();
    logic [HF_HOST_LINE_W-1:0] addr;
    longint line;
    int host = 2 * mix_fail_rank;
    mix_fault_on = 1'b1;
    mix_faults_apply();
    reg_write(ErrRegThreshold, 32'(MixThreshold));
    reg_write(ErrRegCommit, 32'h1);
    hf_err_set_threshold(MixThreshold);
    mix_note("threshold commits");
    mix_mark_start = cycle;
    $display("[%0d] %s: device %0d of subch %0d rank %0d returns garbage, threshold %0d", cycle,
             test_name, mix_fail_device, mix_fail_subch, mix_fail_rank, MixThreshold);
    for (int i = 0; i < 4; i++) begin
      if (mix_line_of(host, mix_fail_subch, addr, line)) push(host, HF_OP_RD, addr);
    end
  endtask

  // Wait for the marking in the design, then turn marking off again
  task automatic mix_fail_poll();
    logic [HF_APB_DATA_W-1:0] state;
    logic [HF_HOST_LINE_W-1:0] addr;
    longint line;
    // Both the design and the model must have marked the device before marking is turned off
    reg_read(rank_state_reg(mix_fail_subch, mix_fail_rank), state);
    if (!state[0] || hf_err_rank_state(mix_fail_subch, mix_fail_rank) == 0) begin
      if (cycle - mix_mark_start > MixMarkLimit) begin
        tb_error($sformatf("device %0d of subch %0d rank %0d not marked %0d cycles after its fault",
                           mix_fail_device, mix_fail_subch, mix_fail_rank, MixMarkLimit));
        mix_marked = 1'b1;
      end else if (mix_line_of(2 * mix_fail_rank, mix_fail_subch, addr, line)) begin
        push(2 * mix_fail_rank, HF_OP_RD, addr);
      end
      return;
    end
    mix_marked = 1'b1;
    reg_write(ErrRegThreshold, 32'(ThresholdOff));
    reg_write(ErrRegCommit, 32'h1);
    hf_err_set_threshold(ThresholdOff);
    mix_note("threshold commits");
    mix_note("devices marked");
    $display("[%0d] %s: RANK_STATE[%0d][%0d] 0x%08x, %0d cycles after the fault, marking off",
             cycle, test_name, mix_fail_subch, mix_fail_rank, state, cycle - mix_mark_start);
    check_rank(mix_fail_subch, mix_fail_rank);
  endtask

  // One look at the watermark: it only grows, and every line below it had an OKAY write-back
  task automatic mix_spare_step();
    logic [HF_APB_DATA_W-1:0] mark;
    logic [HF_APB_DATA_W-1:0] state;
    longint final_mark = longint'(mix_spare_limit) + 1;
    reg_read(spare_mark_reg(mix_fail_subch, mix_fail_rank), mark);
    mark &= reg_const("HF_PMC_SPARE_MARK_MASK");
    if (longint'(mark) < mix_spare_last) begin
      tb_error($sformatf("SPARE_MARK fell from %0d to %0d", mix_spare_last, mark));
    end
    if (longint'(mark) > final_mark) begin
      tb_error($sformatf("SPARE_MARK %0d is past the limit's %0d", mark, final_mark));
      mark = 32'(final_mark);
    end
    for (longint l = mix_spare_last; l < longint'(mark); l++) begin
      if (!mon_b_ok.exists(mon_key(mix_fail_subch, (longint'(mix_fail_rank) << 30) | l))) begin
        if (mix_spare_order_errors++ < 4) begin
          tb_error($sformatf("SPARE_MARK %0d passed line %0d before its OKAY write-back", mark, l));
        end
      end
    end
    if (longint'(mark) > mix_spare_last) mix_spare_last = longint'(mark);
    reg_read(rank_state_reg(mix_fail_subch, mix_fail_rank), state);
    if (state[0] && !state[9] && longint'(mark) == final_mark) begin
      mix_spare_done = 1'b1;
      $display("[%0d] %s: sparing of subch %0d rank %0d done, SPARE_MARK %0d", cycle, test_name,
               mix_fail_subch, mix_fail_rank, mark);
    end
  endtask

  // Main loop

  task automatic mix_action();
    int pick = rng_below(mix_rng, 100);
    if (pick < 6) mix_settings();
    else if (pick < 14) mix_register_reset();
    else if (pick < 24 && Cfg.ExtentMgrEn) mix_extent();
    else if (pick < 40) mix_apb_reads();
    else if (!mix_marked) return;
    else if (pick < 44) mix_leak_commit();
    else if (pick < 52) mix_inject();
    else if (pick < 64) mix_fault_change();
    else if (pick < 78) mix_corrupt();
    else if (pick < 84 && Cfg.ScrubEn) mix_corrupt_patrol();
  endtask

  task automatic mix_report();
    logic [HF_APB_DATA_W-1:0] value;
    longint patrol = 0;
    longint done = 0;
    longint written = 0;
    string needed[$];
    mix_note("requests sent", int'(hf_model_stat(StatReads) + hf_model_stat(StatWrites)));
    mix_note("partial writes", hf_model_stat(StatPartial));
    mix_note("hot line requests", int'(mix_hot_hits));
    mix_note("corrected reads", hf_model_stat(StatCorrected));
    mix_note("uncorrectable reads", hf_model_stat(StatUncorr));
    mix_note("AXI error responses", hf_model_stat(StatAxiErr) + hf_model_stat(StatMemErr));
    mix_note("permission errors", hf_model_stat(StatPermErr));
    mix_note("requests refused by a release",
             int'(race_refused[0] + race_refused[1] + race_refused[2] + race_refused[3] +
                  race_refused[4] + race_refused[5] + race_refused[6] + race_refused[7]));
    mix_note("commits", int'(commit_count));
    if (Cfg.ScrubEn) begin
      for (int s = 0; s < NumSubch; s++) begin
        reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_POS[%0d]", s))), value);
        patrol += longint'(value);
        reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_DONE[%0d]", s))), value);
        done += longint'(value);
        reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_WRITTEN[%0d]", s))), value);
        written += longint'(value);
      end
      mix_note("patrol reads", int'(patrol));
      mix_note("demand scrubs", int'(done - patrol));
      mix_note("scrub write-backs", int'(written));
    end
    if (Cfg.SparingEn) mix_note("lines spared", int'(mix_spare_last));

    // Every mechanism the build has must have run
    needed = '{"requests sent", "partial writes", "hot line requests", "corrected reads",
               "uncorrectable reads", "AXI error responses", "permission errors",
               "devices marked", "symbol device faults", "garbage device faults",
               "stuck device faults", "stored line errors", "injections armed",
               "port resets in abort mode", "port resets in drain mode",
               "port resets through HOST_CTRL", "window commits", "threshold commits",
               "settings commits", "event queue pops"};
    if (Cfg.ScrubEn) begin
      needed.push_back("patrol reads");
      needed.push_back("demand scrubs");
      needed.push_back("scrub write-backs");
      needed.push_back("stored line errors ahead of the patrol");
    end
    if (Cfg.SparingEn) needed.push_back("lines spared");
    if (Cfg.ExtentMgrEn) begin
      needed.push_back("extents released");
      needed.push_back("extents added");
      needed.push_back("extents shared");
    end
    $display("[%0d] %s: mechanisms exercised", cycle, test_name);
    foreach (mix_names[i]) $display("  %s: %0d", mix_names[i], mix_count[mix_names[i]]);
    foreach (needed[i]) begin
      if (!mix_count.exists(needed[i]) || mix_count[needed[i]] == 0) begin
        tb_error($sformatf("%s: %s never exercised", test_name, needed[i]));
      end else begin
        tb_pass();
      end
    end
    if (!mix_count.exists("fatal errors (opcode)") && !mix_count.exists("fatal errors (mask)") &&
        !mix_count.exists("fatal errors (tag)") &&
        !mix_count.exists("fatal errors (response credit)")) begin
      tb_error($sformatf("%s: no fatal error exercised", test_name));
    end
  endtask

  task automatic test_random_all();
    longint start;
    longint quiet_until = 0;
    int windows = 0;
    bit window_due;
    mix_setup();
    fork
      mix_port_thread();
    join_none
    mix_fail_start();

    // Everything at once
    start = cycle;
    while (cycle - start < MixCycles) begin
      if (!mix_marked) mix_fail_poll();
      else if (Cfg.SparingEn && !mix_spare_done) mix_spare_step();

      // Window commits at fixed points, with quiet time around them
      window_due = windows < MixWindowCommits &&
          cycle - start >= (windows + 1) * MixCycles / (MixWindowCommits + 1);
      if (window_due && mix_marked && cycle - mix_commit_cycle >= MixQuiet) begin
        mix_window_commit();
        windows++;
        quiet_until = cycle + MixQuiet;
      end else if (!window_due && cycle >= quiet_until) begin
        mix_action();
      end
      run_cycles(MixStep);
    end

    // Let the port thread finish, then stop the patrol, the injection and the traffic
    $display("[%0d] %s: stopping", cycle, test_name);
    mix_stop = 1'b1;
    start = cycle;
    while (!mix_port_done && cycle - start < MixPortWait) run_cycles(1);
    if (!mix_port_done) tb_error("the port reset thread did not finish");
    if (Cfg.ScrubEn) set_patrol(1'b0, mix_patrol_interval);
    if (mix_inject_armed) begin
      push_inject(1'b0, 1'b0, mix_inject_subch, mix_inject_rank, 0, 0);
      wait_apb_idle();
      mix_inject_armed = 1'b0;
    end
    drain();

    // The sparing pass ends, and the rank is stored as the model expects
    if (Cfg.SparingEn && mix_marked) begin
      start = cycle;
      while (!mix_spare_done && cycle - start < MixSpareWait) begin
        mix_spare_step();
        run_cycles(32);
      end
      if (!mix_spare_done) begin
        tb_error($sformatf("sparing of subch %0d rank %0d not done %0d cycles after the traffic",
                           mix_fail_subch, mix_fail_rank, MixSpareWait));
      end else if (mix_spare_order_errors == 0) begin
        tb_pass();
      end
      run_cycles(ScrubSettle);
      spare_settle(mix_fail_subch, mix_fail_rank, 0);
    end else begin
      run_cycles(ScrubSettle);
      check_rank(mix_fail_subch, mix_fail_rank);
    end
    mix_on = 1'b0;
    mix_report();
  endtask
