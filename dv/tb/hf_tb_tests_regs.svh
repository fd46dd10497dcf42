// Register block tests through the top level

  localparam longint CommitRunCycles = 3000;

  // Queue one APB access
  function automatic void apb_push(bit write, int addr, logic [31:0] data = '0,
                                   bit has_expect = 1'b0, logic [31:0] expect_value = '0,
                                   logic [31:0] expect_mask = '0);
    apb_op_t op;
    op.write = write;
    op.addr = HF_APB_ADDR_W'(addr);
    op.data = data;
    op.has_expect = has_expect;
    op.expect_value = expect_value;
    op.expect_mask = expect_mask;
    apb_q.push_back(op);
  endfunction

  task automatic apb_wait();
    longint start = cycle;
    while (apb_q.size() > 0 && cycle - start < 20000) run_cycles(1);
    run_cycles(4);
    if (apb_q.size() > 0) tb_error("APB queue did not drain");
  endtask

  function automatic void apb_commit();
    apb_push(1'b1, reg_offset("COMMIT"), reg_const("HF_PMC_COMMIT_GO"));
  endfunction

  // Read or write every register in the header's table
  function automatic void apb_read_all();
    foreach (reg_table[offset]) apb_push(1'b0, offset);
  endfunction

  // Reset values, read-back and refused accesses through the top level
  task automatic test_reg_map();
    logic [31:0] value;
    int holes[$];
    holes = '{'h000C, 'h0074, 'h00C0, 'h03FC, 'h0500, 'h100C, 'h1088, 'h1800, 'h2A00, 'h3800,
              'h4000, 'hFFFC, 'h0011, 'h1002};

    // Status registers at their reset values, before any request or register write
    $display("[%0d] reg_map: reading %0d registers right after reset", cycle, reg_table.size());
    apb_read_all();
    apb_wait();
    if (status_reset_reads == 0) tb_error("reg_map: no status register was read at reset");
    else $display("[%0d] reg_map: %0d status registers read at their reset values", cycle,
                  status_reset_reads);

    for (int h = 0; h < NumHosts; h++) begin
      random_traffic(h);
      issue_pct[h] = 10;
      miss_pct[h]  = 0;
    end
    run_cycles(PartitionLoadCycles + 100);

    $display("[%0d] reg_map: reading %0d registers at their reset values", cycle, reg_table.size());
    apb_read_all();
    for (int h = 0; h < NumHosts; h++) begin
      apb_push(1'b0, reg_offset($sformatf("HOST_STATUS[%0d]", h)), '0, 1'b1, '0,
               reg_const("HF_PMC_HOST_STATUS_FATAL"));
    end
    apb_push(1'b0, reg_offset("INJ_STATUS"), '0, 1'b1, '0, reg_const("HF_PMC_INJ_STATUS_FIRED"));
    apb_wait();

    // Shadow writes change nothing until a commit
    $display("[%0d] reg_map: writing every register under traffic", cycle);
    foreach (reg_table[offset]) begin
      value = $urandom;
      if (offset == reg_offset("COMMIT")) value[0] = 1'b0;
      if (reg_table[offset].name == "EXT_CMD") value[31] = 1'b0;
      apb_push(1'b1, offset, value);
    end
    foreach (holes[i]) begin
      apb_push(1'b1, holes[i], $urandom);
      apb_push(1'b0, holes[i]);
    end
    apb_read_all();
    apb_wait();

    // Put the reset values back and commit them
    $display("[%0d] reg_map: restoring the reset values and committing", cycle);
    foreach (reg_table[offset]) begin
      if (reg_table[offset].kind == RegCfg) apb_push(1'b1, offset, reg_table[offset].reset_value);
    end
    apb_commit();
    apb_read_all();
    apb_wait();
    run_cycles(500);
    drain();
    $display("[%0d] reg_map: %0d reads, %0d writes, %0d refused", cycle, apb_reads, apb_writes,
             apb_refused);
  endtask

  // Second decoder map: the lower half of every host's window at 256 B granularity, the upper
  // half in its own window. Upper-half addresses decode to the same line under both maps.
  function automatic void push_split_map();
    logic [31:0] half;
    logic [31:0] ctrl_low;
    logic [31:0] ctrl_high;
    half = 32'(NumSubch * HF_DEFAULT_SLOTS / 2);
    for (int h = 0; h < NumHosts; h++) begin
      ctrl_low = (32'd3 << reg_const("HF_PMC_WIN_CTRL_WAYS_SHIFT")) |
                 (32'(h * HF_DEFAULT_SLOTS) << reg_const("HF_PMC_WIN_CTRL_LOCAL_SHIFT"));
      ctrl_high = (32'd3 << reg_const("HF_PMC_WIN_CTRL_WAYS_SHIFT")) |
                  reg_const("HF_PMC_WIN_CTRL_GRAN_4K") |
                  (32'(h * HF_DEFAULT_SLOTS + HF_DEFAULT_SLOTS / 2) <<
                   reg_const("HF_PMC_WIN_CTRL_LOCAL_SHIFT"));
      apb_push(1'b1, reg_offset($sformatf("WIN_SIZE[%0d][0]", h)), half);
      apb_push(1'b1, reg_offset($sformatf("WIN_CTRL[%0d][0]", h)), ctrl_low);
      apb_push(1'b1, reg_offset($sformatf("WIN_BASE[%0d][1]", h)),
               reg_const("HF_PMC_WIN_BASE_VALID") | half);
      apb_push(1'b1, reg_offset($sformatf("WIN_SIZE[%0d][1]", h)), half);
      apb_push(1'b1, reg_offset($sformatf("WIN_CTRL[%0d][1]", h)), ctrl_high);
    end
  endfunction

  function automatic void push_default_map();
    int offset;
    for (int h = 0; h < NumHosts; h++) begin
      for (int w = 0; w < 2; w++) begin
        offset = reg_offset($sformatf("WIN_BASE[%0d][%0d]", h, w));
        apb_push(1'b1, offset, reg_table[offset].reset_value);
        offset = reg_offset($sformatf("WIN_SIZE[%0d][%0d]", h, w));
        apb_push(1'b1, offset, reg_table[offset].reset_value);
        offset = reg_offset($sformatf("WIN_CTRL[%0d][%0d]", h, w));
        apb_push(1'b1, offset, reg_table[offset].reset_value);
      end
    end
  endfunction

  // A decoder map committed under traffic: each request uses one map as a whole
  task automatic test_reg_commit();
    longint in_flight;
    random_memory(60);
    for (int h = 0; h < NumHosts; h++) begin
      random_traffic(h);
      issue_pct[h] = 60 + rng_below(rng, 40);
      miss_pct[h] = 0;
    end
    run_cycles(PartitionLoadCycles + 1500);

    for (int round = 0; round < 2; round++) begin
      if (round == 0) push_split_map();
      else push_default_map();
      apb_wait();
      in_flight = total_outstanding();
      map_old_only = 0;
      map_new_only = 0;
      map_either = 0;
      apb_commit();
      apb_wait();
      $display("[%0d] reg_commit: %0s map committed with %0d requests outstanding", cycle,
               (round == 0) ? "split" : "default", in_flight);
      run_cycles(CommitRunCycles);
      $display("[%0d] reg_commit: requests in flight at the commit: %0d old map, %0d new map, %0d same line under both",
               cycle, map_old_only, map_new_only, map_either);
      if (in_flight == 0 || map_old_only + map_new_only == 0) begin
        tb_error("reg_commit: no request with distinct decodes was in flight at the commit");
      end else begin
        tb_pass();
      end
    end
    drain();
  endtask

  // Program an injection and commit it
  function automatic void push_inject(bit enable, bit once, int subch, int rank, int device,
                                      longint pattern);
    logic [31:0] ctrl;
    ctrl = (32'(subch) << reg_const("HF_PMC_INJ_CTRL_SUBCH_SHIFT")) |
           (32'(rank) << reg_const("HF_PMC_INJ_CTRL_RANK_SHIFT")) |
           (32'(device) << reg_const("HF_PMC_INJ_CTRL_DEV_SHIFT"));
    if (enable) ctrl |= reg_const("HF_PMC_INJ_CTRL_EN");
    if (once) ctrl |= reg_const("HF_PMC_INJ_CTRL_ONCE");
    apb_push(1'b1, reg_offset("INJ_PATTERN_LO"), pattern[31:0]);
    apb_push(1'b1, reg_offset("INJ_PATTERN_HI"), pattern[63:32]);
    apb_push(1'b1, reg_offset("INJ_CTRL"), ctrl);
    apb_commit();
  endfunction

  // Host h owns slots h*128 and up, so its lines sit in rank h/2
  function automatic int rank_host(int rank);
    return 2 * rank;
  endfunction

  // Turn sparing and marking off, the threshold at all ones. A device marked while reads of its
  // rank are in flight leaves their layout open, so their records could not be predicted, and
  // a marked device would start a sparing run that re-encodes its rank under the test.
  task automatic engines_setup();
    hf_model_set_spare(0, int'(HF_RANK_LINE_W'('1)));
    hf_err_set_threshold(int'(reg_const("HF_PMC_BUCKET_THRESHOLD_MASK")));
    apb_push(1'b1, reg_offset("BUCKET_THRESHOLD"), reg_const("HF_PMC_BUCKET_THRESHOLD_MASK"));
    if (Cfg.SparingEn) apb_push(1'b1, reg_offset("SPARE_CTRL"), '0);
    apb_commit();
    apb_wait();
  endtask

  // Read the lines one at a time, each left alone until its demand scrub is over so that the
  // demand queue never fills
  task automatic read_each(int host, logic [HF_HOST_LINE_W-1:0] lines[$]);
    foreach (lines[i]) begin
      push(host, HF_OP_RD, lines[i]);
      wait_idle();
      run_cycles(CorrScrubSettle);
    end
  endtask

  // Check that no demand record of the subchannel was dropped
  function automatic void push_drop_check(int subch);
    if (Cfg.ScrubEn) begin
      apb_push(1'b0, reg_offset($sformatf("SCRUB_DROP[%0d]", subch)), '0, 1'b1, '0, '1);
    end
  endfunction

  // Injected writes read back corrected or uncorrectable as the model predicts
  task automatic test_inject();
    int subch = 3;
    int rank = 1;
    int host;
    int other;
    logic [HF_HOST_LINE_W-1:0] lines[$];
    logic [HF_HOST_LINE_W-1:0] addr;
    longint start_corrected;
    longint start_uncorr;
    logic [HF_HOST_LINE_W-1:0] uncorr_lines[$];
    hf_model_init(NumHosts, NumSubch, 1);
    engines_setup();
    $display("[%0d] inject: the model expects the corrector", cycle);
    host  = rank_host(rank);
    other = (host + 2) % NumHosts;
    for (int s = 0; s < NumSubch; s++) latency_jitter[s] = 5;
    run_cycles(PartitionLoadCycles + 50);
    start_corrected = hf_model_stat(StatCorrected);
    start_uncorr = hf_model_stat(StatUncorr);

    // Every matching write gets one device's pattern
    $display("[%0d] inject: device 4 of subch %0d rank %0d on every write", cycle, subch, rank);
    push_inject(1'b1, 1'b0, subch, rank, 4, longint'(rng_next(rng) | 64'h1));
    apb_wait();
    for (int i = 0; i < 8; i++) begin
      addr = any_line(subch);
      lines.push_back(addr);
      push(host, HF_OP_WR, addr);
      addr = any_line(subch);
      push(host, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
      lines.push_back(addr);
      addr = any_line((subch + 1) % NumSubch);
      push(host, HF_OP_WR, addr);
      lines.push_back(addr);
      addr = any_line(subch);
      push(other, HF_OP_WR, addr);
      push(other, HF_OP_RD, addr);
    end
    wait_idle();
    push_inject(1'b0, 1'b0, subch, rank, 4, 0);
    apb_wait();
    read_each(host, lines);

    // A check device, then a data device on top of a memory fault, which is uncorrectable
    push_inject(1'b1, 1'b0, subch, rank, 9, longint'(rng_next(rng) | 64'h1));
    apb_wait();
    lines.delete();
    for (int i = 0; i < 6; i++) begin
      addr = any_line(subch);
      lines.push_back(addr);
      push(host, HF_OP_WR, addr);
    end
    wait_idle();
    push_inject(1'b1, 1'b0, subch, rank, 2, longint'(rng_next(rng) | 64'h1));
    apb_wait();
    for (int i = 0; i < 6; i++) begin
      addr = any_line(subch);
      lines.push_back(addr);
      push(host, HF_OP_WR, addr);
    end
    wait_idle();
    push_inject(1'b0, 1'b0, subch, rank, 2, 0);
    apb_wait();
    read_each(host, lines);

    // Store the data-device lines again, since their demand scrubs rewrote them clean
    push_inject(1'b1, 1'b0, subch, rank, 2, longint'(rng_next(rng) | 64'h1));
    apb_wait();
    for (int i = 6; i < 12; i++) begin
      uncorr_lines.push_back(lines[i]);
      push(host, HF_OP_WR, lines[i]);
    end
    wait_idle();
    push_inject(1'b0, 1'b0, subch, rank, 2, 0);
    apb_wait();
    hf_model_set_fault(subch, rank, 7, FaultXor, longint'(rng_next(rng) | 64'h1));
    read_each(host, uncorr_lines);
    hf_model_clear_faults();

    // A once-injection hits the first matching write only
    $display("[%0d] inject: once on device 0", cycle);
    push_inject(1'b1, 1'b1, subch, rank, 0, longint'(rng_next(rng) | 64'h1));
    apb_wait();
    lines.delete();
    for (int i = 0; i < 4; i++) begin
      addr = any_line(subch);
      lines.push_back(addr);
      push(host + 1, HF_OP_WR, addr, '1, 1'b0, 1'b1);
    end
    wait_idle();
    if (hf_model_inject_fired() == 0) tb_error("inject: the model saw no once-injection");
    apb_push(1'b0, reg_offset("INJ_STATUS"), '0, 1'b1, reg_const("HF_PMC_INJ_STATUS_FIRED"),
             reg_const("HF_PMC_INJ_STATUS_FIRED"));
    apb_push(1'b1, reg_offset("INJ_CTRL"), '0);
    apb_commit();
    apb_push(1'b0, reg_offset("INJ_STATUS"), '0, 1'b1, '0, reg_const("HF_PMC_INJ_STATUS_FIRED"));
    apb_wait();
    read_each(host + 1, lines);

    // The line counters follow the corrector's records, without those of demand scrubs
    $display("[%0d] inject: model counts %0d corrected and %0d uncorrectable reads", cycle,
             hf_model_stat(StatCorrected) - start_corrected,
             hf_model_stat(StatUncorr) - start_uncorr);
    if (hf_model_stat(StatCorrected) == start_corrected) tb_error("inject: no read was corrected");
    if (hf_model_stat(StatUncorr) == start_uncorr) tb_error("inject: no read was uncorrectable");
    apb_push(1'b0, reg_offset($sformatf("CORR_LINES[%0d]", subch)), '0, 1'b1,
             32'(hf_err_lines(subch, 0)), '1);
    apb_push(1'b0, reg_offset($sformatf("UNCORR_LINES[%0d]", subch)), '0, 1'b1,
             32'(hf_err_lines(subch, 1)), '1);
    push_drop_check(subch);
    apb_wait();
    drain();
  endtask

  // Injection on one device over a memory fault on another device of the rank, so the lines
  // are uncorrectable and every read of them returns poison
  task automatic test_inject_poison();
    int subch = NumSubch - 1;
    int rank = 0;
    int host;
    logic [HF_HOST_LINE_W-1:0] lines[$];
    logic [HF_HOST_LINE_W-1:0] addr;
    longint start_corrected;
    longint start_uncorr;
    longint pattern;
    host = rank_host(rank);
    hf_model_init(NumHosts, NumSubch, 1);
    engines_setup();
    run_cycles(PartitionLoadCycles + 50);

    // Store full and partial writes with device 3 corrupted
    $display("[%0d] inject_poison: device 3 of subch %0d rank %0d on every write", cycle, subch,
             rank);
    pattern = longint'(rng_next(rng) | 64'h1);
    push_inject(1'b1, 1'b0, subch, rank, 3, pattern);
    apb_wait();
    for (int i = 0; i < 12; i++) begin
      addr = any_line(subch);
      lines.push_back(addr);
      if (i % 3 == 2) push(host, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
      else push(host, HF_OP_WR, addr);
    end
    wait_idle();
    push_inject(1'b0, 1'b0, subch, rank, 3, 0);
    apb_wait();

    // One bad device is still corrected
    start_corrected = hf_model_stat(StatCorrected);
    read_each(host, lines);
    if (hf_model_stat(StatCorrected) - start_corrected != longint'(lines.size())) begin
      tb_error($sformatf("inject_poison: model corrected %0d of %0d reads with one bad device",
                         hf_model_stat(StatCorrected) - start_corrected, lines.size()));
    end else begin
      tb_pass();
    end

    // Store the lines again, since their demand scrubs rewrote them clean
    push_inject(1'b1, 1'b0, subch, rank, 3, pattern);
    apb_wait();
    foreach (lines[i]) begin
      if (i % 3 == 2) push(host, HF_OP_WR_PTL, lines[i], rng_next(rng) | 64'h1);
      else push(host, HF_OP_WR, lines[i]);
    end
    wait_idle();
    push_inject(1'b0, 1'b0, subch, rank, 3, 0);
    apb_wait();

    // A second bad device makes every line uncorrectable
    $display("[%0d] inject_poison: memory fault on device 8, reading %0d lines", cycle,
             lines.size());
    hf_model_set_fault(subch, rank, 8, FaultXor, longint'(rng_next(rng) | 64'h1));
    start_uncorr = hf_model_stat(StatUncorr);
    read_each(host, lines);
    hf_model_clear_faults();
    push_drop_check(subch);
    apb_wait();
    if (hf_model_stat(StatUncorr) - start_uncorr != longint'(lines.size())) begin
      tb_error($sformatf("inject_poison: model found %0d of %0d reads uncorrectable",
                         hf_model_stat(StatUncorr) - start_uncorr, lines.size()));
    end else begin
      tb_pass();
    end
    drain();
  endtask

  // rst_ni in the setup and access phases of an APB write, and an access right after each
  task automatic test_reg_reset();
    int addr;
    addr = reg_offset("MSI_DATA");
    random_memory(60);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    run_cycles(PartitionLoadCycles + 500);
    for (int round = 0; round < 2; round++) begin
      apb_push(1'b1, addr, 32'h1357_9bdf);
      apb_commit();
      apb_wait();
      apb_push(1'b1, addr, 32'h0bad_cafe);

      // Wait for the chosen phase of the write, then reset in the next half cycle
      while (!(apb_psel && (round == 0 ? !apb_penable : apb_penable))) @(negedge clk);
      $display("[%0d] reg_reset: rst_ni asserted in the %0s phase of a write", cycle,
               round == 0 ? "setup" : "access");
      reset_count++;
      rst_ni = 1'b0;
      apb_push(1'b0, addr);
      apb_push(1'b1, addr, 32'h2468_ace0);
      apb_push(1'b0, addr);
      repeat (3 + rng_below(rng, 10)) @(negedge clk);
      rst_ni = 1'b1;
      $display("[%0d] reg_reset: released with an APB read queued for the first cycle", cycle);
      apb_wait();
      run_cycles(PartitionLoadCycles + 1000);
    end
    drain();
  endtask
