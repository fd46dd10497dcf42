// Silent hosts and the host share of the subchannel contexts

  localparam longint SilentBaseStart = 1000;
  localparam longint SilentBaseEnd = 4000;
  localparam longint SilentStart = 4000;
  localparam longint SilentMeasureStart = 6000;
  localparam longint SilentMeasureEnd = 9000;
  localparam real SilentDropLimit = 0.10;
  localparam longint CtxTrafficCycles = 12000;
  localparam longint CtxSecondCycles = 4000;
  localparam int CtxSubch = 2;
  localparam int ProbeLatency = 400;
  localparam int ProbeReads = 90;
  localparam int ProbeWrites = 45;

  // Wait for the first request credits and return that cycle
  task automatic wait_partition_load(output longint origin);
    longint start = cycle;
    bit loaded = 1'b0;
    while (!loaded && cycle - start < 2 * PartitionLoadCycles) begin
      run_cycles(1);
      for (int h = 0; h < NumHosts; h++) loaded |= first_credit_cycle[h] >= 0;
    end
    if (!loaded) tb_error($sformatf("no request credit %0d cycles after reset", cycle - start));
    origin = cycle;
    $display("[%0d] %s: partition load over, cycle 0 of the test", cycle, test_name);
  endtask

  task automatic run_until(longint target);
    if (cycle < target) run_cycles(target - cycle);
  endtask

  // Turn marking, leaking and sparing off and set the context caps, in one commit
  task automatic silent_settings(bit set_cap, logic [31:0] ctx_cap = '0);
    hf_model_set_spare(0, int'(HF_RANK_LINE_W'('1)));
    hf_err_set_threshold(int'(reg_const("HF_PMC_BUCKET_THRESHOLD_MASK")));
    apb_push(1'b1, reg_offset("BUCKET_THRESHOLD"), reg_const("HF_PMC_BUCKET_THRESHOLD_MASK"));
    apb_push(1'b1, reg_offset("LEAK_PERIOD"), '0);
    if (Cfg.SparingEn) apb_push(1'b1, reg_offset("SPARE_CTRL"), '0);
    if (set_cap) apb_push(1'b1, reg_offset("CTX_CAP"), ctx_cap);
    apb_commit();
    apb_wait();
    $display("[%0d] %s: bucket threshold 0xffff, leak and sparing off, CTX_CAP 0x%08x", cycle,
             test_name, reg_active[reg_offset("CTX_CAP")]);
  endtask

  function automatic void silent_memory(int latency, int jitter);
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = latency;
      wr_latency[s] = latency;
      latency_jitter[s] = jitter;
    end
  endfunction

  function automatic longint responses_of(int first, int last);
    longint sum = 0;
    for (int h = first; h <= last; h++) sum += rsp_count[h];
    return sum;
  endfunction

  // Hosts below the first active one never give a response credit and join the traffic
  // halfway. The active hosts' responses per cycle must stay within 10% of their rate with
  // the silent hosts idle.
  task automatic test_silent(int silent, int read_pct, int silent_read_pct);
    longint origin;
    longint base_start[NumHosts];
    longint base_end[NumHosts];
    longint hold_start[NumHosts];
    longint base_count = 0;
    longint hold_count = 0;
    real base_rate;
    real hold_rate;
    real span_base = real'(SilentBaseEnd - SilentBaseStart);
    real span_hold = real'(SilentMeasureEnd - SilentMeasureStart);

    // Set up every host, the silent ones idle and withholding
    silent_memory(10, 30);
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = h >= silent;
      issue_pct[h] = 50;
      rd_pct[h] = (h < silent) ? silent_read_pct : read_pct;
      ptl_pct[h] = 0;
      credit_pct[h] = 100;
      credit_hold[h] = h < silent;
      timeout_ok[h] = h < silent;
    end
    wait_partition_load(origin);
    silent_settings(1'b0);
    $display("[%0d] %s: hosts %0d to %0d active with %0d%% reads, the silent hosts %0d%% reads",
             cycle, test_name, silent, NumHosts - 1, read_pct, silent_read_pct);

    // Measure the active hosts alone
    run_until(origin + SilentBaseStart);
    for (int h = 0; h < NumHosts; h++) base_start[h] = rsp_count[h];
    run_until(origin + SilentBaseEnd);
    for (int h = 0; h < NumHosts; h++) base_end[h] = rsp_count[h];
    for (int h = silent; h < NumHosts; h++) base_count += base_end[h] - base_start[h];
    base_rate = real'(base_count) / span_base;
    $display("[%0d] %s: hosts %0d to %0d, %.3f responses per cycle alone", cycle, test_name,
             silent, NumHosts - 1, base_rate);

    // Start the silent hosts. The watchdog is stretched over the window, so a stalled block
    // is measured too.
    run_until(origin + SilentStart);
    for (int h = 0; h < silent; h++) gen_en[h] = 1'b1;
    watchdog_limit = 2 * (SilentMeasureEnd - SilentStart);
    $display("[%0d] %s: hosts 0 to %0d start without response credits", cycle, test_name,
             silent - 1);
    run_until(origin + SilentMeasureStart);
    for (int h = 0; h < NumHosts; h++) hold_start[h] = rsp_count[h];
    run_until(origin + SilentMeasureEnd);
    for (int h = silent; h < NumHosts; h++) hold_count += rsp_count[h] - hold_start[h];
    hold_rate = real'(hold_count) / span_hold;

    // Report each host and compare the rates
    for (int h = 0; h < NumHosts; h++) begin
      $display("%s: host %0d %.3f responses per cycle alone, %.3f beside the silent hosts, %0d outstanding",
               test_name, h, real'(base_end[h] - base_start[h]) / span_base,
               real'(rsp_count[h] - hold_start[h]) / span_hold, outstanding[h]);
    end
    $display("%s: hosts %0d to %0d, %.3f responses per cycle alone, %.3f beside %0d silent hosts (at least %.3f)",
             test_name, silent, NumHosts - 1, base_rate, hold_rate, silent,
             (1.0 - SilentDropLimit) * base_rate);
    if (base_count == 0) begin
      tb_error($sformatf("%s: no response to the active hosts alone", test_name));
    end else if (hold_rate < (1.0 - SilentDropLimit) * base_rate) begin
      tb_error($sformatf("%s: the active hosts lost %.1f%% of their responses per cycle",
                         test_name, 100.0 * (1.0 - hold_rate / base_rate)));
    end else begin
      tb_pass();
    end
    for (int h = 0; h < silent; h++) begin
      if (outstanding[h] == 0) tb_error($sformatf("%s: silent host %0d sent nothing", test_name, h));
    end

    // Give the silent hosts their credits and check every held response
    watchdog_limit = WatchdogLimit;
    $display("[%0d] %s: every host returns its response credits", cycle, test_name);
    drain();
  endtask

  // Contexts of one kind that a host alone on a subchannel can hold under a cap. It can always
  // take a sixteenth of the host contexts, rounded up, and more only while it holds fewer than
  // are free and more are free than the other hosts can still take to reach their sixteenth.
  function automatic int ctx_share(int cap, int host_ctx);
    int kept = (host_ctx + 15) / 16;
    int others = (NumHosts - 1) * kept;
    int limit = (cap < host_ctx) ? cap : host_ctx;
    int held = 0;
    while (held < limit &&
           (held < kept || (held < host_ctx - held && host_ctx - held > others))) begin
      held++;
    end
    return held;
  endfunction

  // One host fills its share of the contexts of subchannels 0 and 1 behind slow memory. The
  // most commands open at once on each must be exactly its share, so a lost context shows as
  // a lower peak. Both subchannels answer together, so the responses wait in the block for
  // the host port.
  task automatic ctx_probe(logic [31:0] ctx_cap, int host, string label);
    int cap_rd;
    int cap_wr;
    int want_rd;
    int want_wr;
    cap_rd = int'((ctx_cap & reg_const("HF_PMC_CTX_CAP_RD_MASK")) >>
                  reg_const("HF_PMC_CTX_CAP_RD_SHIFT"));
    cap_wr = int'((ctx_cap & reg_const("HF_PMC_CTX_CAP_WR_MASK")) >>
                  reg_const("HF_PMC_CTX_CAP_WR_SHIFT"));
    want_rd = ctx_share(cap_rd, int'(Cfg.RdCtx - Cfg.RdCtxRsv));
    want_wr = ctx_share(cap_wr, int'(Cfg.WrCtx - Cfg.WrCtxRsv));
    silent_memory(ProbeLatency, 0);
    $display("[%0d] %s %s: host %0d fills its contexts on subch 0 and 1", cycle, test_name, label,
             host);

    // Fill the read contexts
    for (int s = 0; s < CtxSubch; s++) host_rd_peak[s] = 0;
    for (int i = 0; i < ProbeReads; i++) begin
      for (int s = 0; s < CtxSubch; s++) push(host, HF_OP_RD, any_line(s));
    end
    wait_idle();

    // Fill the write contexts
    for (int s = 0; s < CtxSubch; s++) host_wr_peak[s] = 0;
    for (int i = 0; i < ProbeWrites; i++) begin
      for (int s = 0; s < CtxSubch; s++) push(host, HF_OP_WR, any_line(s));
    end
    wait_idle();

    // Compare the peaks with the share
    for (int s = 0; s < CtxSubch; s++) begin
      $display("[%0d] %s %s: %0d reads and %0d writes open at once on subch %0d (share %0d and %0d)",
               cycle, test_name, label, host_rd_peak[s], host_wr_peak[s], s, want_rd, want_wr);
      if (host_rd_peak[s] != want_rd || host_wr_peak[s] != want_wr) begin
        tb_error($sformatf("%s %s: host %0d held %0d reads and %0d writes open on subch %0d, expected %0d and %0d",
                           test_name, label, host, host_rd_peak[s], host_wr_peak[s], s, want_rd,
                           want_wr));
      end else begin
        tb_pass();
      end
    end
  endtask

  // Traffic of every host on subchannels 0 and 1, then a drain
  task automatic ctx_traffic(longint span, string label);
    longint start_count = responses_of(0, NumHosts - 1);
    silent_memory(20, 40);
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = 1'b1;
      issue_pct[h] = 50;
      rd_pct[h] = 75;
      ptl_pct[h] = 0;
      credit_pct[h] = 100;
      subch_mask[h] = NumSubch'((1 << CtxSubch) - 1);
    end
    $display("[%0d] %s %s: every host on subch 0 and 1 for %0d cycles", cycle, test_name, label,
             span);
    run_cycles(span);
    for (int h = 0; h < NumHosts; h++) gen_en[h] = 1'b0;
    wait_idle();
    $display("[%0d] %s %s: drained, %.3f responses per cycle", cycle, test_name, label,
             real'(responses_of(0, NumHosts - 1) - start_count) / real'(span));
  endtask

  // A cap above the default, then two rounds of traffic on the same subchannels with the
  // contexts counted after each
  task automatic test_ctx_cap(logic [31:0] ctx_cap);
    longint origin;
    wait_partition_load(origin);
    silent_settings(1'b1, ctx_cap);
    ctx_traffic(CtxTrafficCycles, "first round");
    ctx_probe(ctx_cap, 0, "after the first round");
    ctx_traffic(CtxSecondCycles, "second round");
    ctx_probe(ctx_cap, NumHosts - 1, "after the second round");
  endtask
