// Silent hosts and the host share of the subchannel contexts

  localparam longint SilentBaseStart = 1000;
  localparam longint SilentBaseEnd = 4000;
  localparam longint SilentStart = 4000;
  localparam longint SilentMeasureStart = 6000;
  localparam longint SilentMeasureEnd = 9000;
  localparam real SilentDropLimit = 0.10;
  localparam int SilentBusyLatency = 80;
  localparam longint CtxTrafficCycles = 12000;
  localparam longint CtxSecondCycles = 4000;
  localparam int CtxSubch = 2;
  localparam int ProbeLatency = 400;
  localparam int ProbeReads = 90;
  localparam int ProbeWrites = 45;
  localparam longint SilentLateSpan = 1000;
  localparam longint SilentTricklePeriod = 300;
  localparam int SilentFillLatency = 600;
  localparam longint SilentFillSpan = 400;
  localparam int SilentFillLeast = 128;

  // How the hosts below the first active one give response credits
  typedef enum int {
    SilentNever,
    SilentFirstOnly,
    SilentLate,
    SilentTrickle
  } silent_credit_e;

  int silent_trickle_hosts = 0;
  longint silent_trickle_period = SilentTricklePeriod;
  longint silent_trickle_next = 0;

  // Hosts below silent_watch_hosts have stopped giving credits. Each one's outstanding requests
  // are noted in the first cycle in which the block holds none of its credits.
  int silent_watch_hosts = 0;
  longint silent_empty_cycle[NumHosts];
  int silent_empty_held[NumHosts];

  // Memory latency and span of the fill phase, and the requests each silent host must hold
  int silent_fill_latency = 0;
  longint silent_fill_span = 0;
  int silent_fill_least = 0;

  // Note the first cycle in which the block holds none of a stopped host's credits
  function automatic void silent_watch();
    for (int h = 0; h < silent_watch_hosts; h++) begin
      if (silent_empty_cycle[h] < 0 && credit_hold[h] && rsp_given[h] == 0) begin
        silent_empty_cycle[h] = cycle;
        silent_empty_held[h]  = outstanding[h];
      end
    end
  endfunction

  // Release the trickling hosts' credit hold for one cycle in each period
  function automatic void silent_tick();
    bit release_now;
    silent_watch();
    if (silent_trickle_hosts == 0) return;
    release_now = cycle >= silent_trickle_next;
    if (release_now) silent_trickle_next += silent_trickle_period;
    for (int h = 0; h < silent_trickle_hosts; h++) begin
      credit_hold[h] = !release_now;
      credit_pct[h]  = 100;
    end
  endfunction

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
    while (cycle < target) begin
      run_cycles(1);
      silent_tick();
    end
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

  // Mean age of the reads of the active hosts answered since the marks
  function automatic real read_age(int first, longint lat_mark[NumHosts],
                                   longint count_mark[NumHosts]);
    longint sum = 0;
    longint count = 0;
    for (int h = first; h < NumHosts; h++) begin
      sum += rd_lat_sum[h] - lat_mark[h];
      count += rd_lat_count[h] - count_mark[h];
    end
    return (count > 0) ? real'(sum) / real'(count) : 0.0;
  endfunction

  // Run to a cycle and average the contexts each host from the first on holds on each
  // subchannel, taken as its commands there less its requests answered from there. A context
  // frees a few cycles before its response reaches the host, so this counts a little high.
  task automatic run_counting(longint target, int first, output real rd_mean,
                              output real wr_mean, output longint rd_most, output longint wr_most);
    longint rd_sum = 0;
    longint wr_sum = 0;
    longint samples = 0;
    longint held;
    rd_most = 0;
    wr_most = 0;
    while (cycle < target) begin
      run_cycles(1);
      silent_tick();
      samples++;
      for (int h = first; h < NumHosts; h++) begin
        for (int s = 0; s < NumSubch; s++) begin
          held = host_subch_ar[h][s] - host_subch_rd_rsp[h][s];
          rd_sum += held;
          if (held > rd_most) rd_most = held;
          held = host_subch_aw[h][s] - host_subch_wr_rsp[h][s];
          wr_sum += held;
          if (held > wr_most) wr_most = held;
        end
      end
    end
    samples *= longint'((NumHosts - first) * NumSubch);
    rd_mean = (samples > 0) ? real'(rd_sum) / real'(samples) : 0.0;
    wr_mean = (samples > 0) ? real'(wr_sum) / real'(samples) : 0.0;
  endtask

  // Hosts below the first active one never give a response credit and join the traffic
  // halfway. The active hosts' responses per cycle must stay within 10% of their rate with
  // the silent hosts idle. The silent hosts can be kept to one subchannel, send partial
  // writes, or give credits as the credit mode says. A fill phase, when set, starts the
  // silent hosts behind a slow memory with the active hosts paused, so they take as many
  // tracker entries as they can while the block still holds their credits.
  task automatic test_silent(int silent, int read_pct, int silent_read_pct, int latency = 10,
                             int jitter = 30, int issue = 50, bit one_subch = 1'b0,
                             int silent_ptl = 0, silent_credit_e credit_mode = SilentNever);
    longint origin;
    longint base_start[NumHosts];
    longint base_end[NumHosts];
    longint hold_start[NumHosts];
    longint lat_mark[NumHosts];
    longint count_mark[NumHosts];
    longint base_count = 0;
    longint hold_count = 0;
    real base_rate;
    real hold_rate;
    real base_age;
    real hold_age;
    real base_rd_ctx;
    real base_wr_ctx;
    real hold_rd_ctx;
    real hold_wr_ctx;
    longint base_rd_most;
    longint base_wr_most;
    longint hold_rd_most;
    longint hold_wr_most;
    longint silent_rd_ctx = 0;
    longint silent_wr_ctx = 0;
    real span_base = real'(SilentBaseEnd - SilentBaseStart);
    real span_hold = real'(SilentMeasureEnd - SilentMeasureStart);
    real change;
    logic [NumSubch-1:0] silent_mask = '1;
    string credit_text = "never give a response credit";
    string held_text = "";
    string direction = "higher";

    // Pick the silent hosts' subchannels
    if (one_subch) silent_mask = NumSubch'(1) << rng_below(rng, NumSubch);
    case (credit_mode)
      SilentFirstOnly: credit_text = $sformatf("give %0d response credits while idle, then none",
                                               RspCreditMax);
      SilentLate: credit_text = $sformatf("give every response credit for %0d cycles, then none",
                                          SilentLateSpan);
      SilentTrickle: credit_text = $sformatf("give one response credit every %0d cycles",
                                             silent_trickle_period);
      default: ;
    endcase

    // Set up every host, the silent ones idle and withholding
    silent_memory(latency, jitter);
    silent_watch_hosts = 0;
    for (int h = 0; h < NumHosts; h++) begin
      silent_empty_cycle[h] = -1;
      silent_empty_held[h]  = 0;
      gen_en[h] = h >= silent;
      issue_pct[h] = issue;
      rd_pct[h] = (h < silent) ? silent_read_pct : read_pct;
      ptl_pct[h] = (h < silent) ? silent_ptl : 0;
      credit_pct[h] = 100;
      credit_hold[h] = (h < silent) && credit_mode != SilentFirstOnly && credit_mode != SilentLate;
      timeout_ok[h] = h < silent;
      if (h < silent) subch_mask[h] = silent_mask;
    end
    wait_partition_load(origin);
    silent_settings(1'b0);
    $display("[%0d] %s: hosts %0d to %0d active with %0d%% reads, the silent hosts %0d%% reads",
             cycle, test_name, silent, NumHosts - 1, read_pct, silent_read_pct);
    $display("[%0d] %s: the silent hosts send %0d%% of their writes partial on subch mask 0x%0h and %s",
             cycle, test_name, silent_ptl, silent_mask, credit_text);
    $display("[%0d] %s: every host issues in %0d%% of the cycles it holds a credit, memory %0d to %0d cycles",
             cycle, test_name, issue, latency, latency + jitter);

    // Measure the active hosts alone
    run_until(origin + SilentBaseStart);
    for (int h = 0; h < NumHosts; h++) begin
      base_start[h] = rsp_count[h];
      lat_mark[h] = rd_lat_sum[h];
      count_mark[h] = rd_lat_count[h];
    end
    run_counting(origin + SilentBaseEnd, silent, base_rd_ctx, base_wr_ctx, base_rd_most,
                 base_wr_most);
    for (int h = 0; h < NumHosts; h++) base_end[h] = rsp_count[h];
    for (int h = silent; h < NumHosts; h++) base_count += base_end[h] - base_start[h];
    base_rate = real'(base_count) / span_base;
    base_age = read_age(silent, lat_mark, count_mark);
    $display("[%0d] %s: hosts %0d to %0d, %.3f responses per cycle alone", cycle, test_name,
             silent, NumHosts - 1, base_rate);

    // Start the silent hosts. The watchdog is stretched over the window, so a stalled block
    // is measured too.
    run_until(origin + SilentStart);
    for (int h = 0; h < silent; h++) begin
      gen_en[h] = 1'b1;
      if (credit_mode == SilentFirstOnly) credit_hold[h] = 1'b1;
      if (credit_mode == SilentFirstOnly && rsp_given[h] != RspCreditMax) begin
        tb_error($sformatf(
                 "%s: the block holds %0d response credits of host %0d at its start, expected %0d",
                 test_name,
                 rsp_given[h],
                 h,
                 RspCreditMax
                 ));
      end
    end
    if (credit_mode == SilentFirstOnly) silent_watch_hosts = silent;
    if (credit_mode == SilentTrickle) begin
      silent_trickle_hosts = silent;
      silent_trickle_next  = cycle + silent_trickle_period;
    end
    watchdog_limit = 2 * (SilentMeasureEnd - SilentStart);
    $display("[%0d] %s: hosts 0 to %0d start, holding %0d response credits each", cycle, test_name,
             silent - 1, rsp_given[0]);

    // Fill the tracker with the silent hosts' requests behind a slow memory
    if (silent_fill_span > 0) begin
      silent_memory(silent_fill_latency, 0);
      for (int h = silent; h < NumHosts; h++) gen_en[h] = 1'b0;
      $display("[%0d] %s: hosts %0d to %0d paused, memory %0d cycles for %0d cycles", cycle,
               test_name, silent, NumHosts - 1, silent_fill_latency, silent_fill_span);
      run_until(origin + SilentStart + silent_fill_span);
      silent_memory(latency, jitter);
      for (int h = silent; h < NumHosts; h++) gen_en[h] = 1'b1;
      for (int h = 0; h < silent; h++) held_text = {held_text, $sformatf(" %0d", outstanding[h])};
      $display(
          "[%0d] %s: hosts %0d to %0d resume, memory %0d cycles, outstanding on hosts 0 to %0d:%s",
          cycle, test_name, silent, NumHosts - 1, latency, silent - 1, held_text);
    end

    if (credit_mode == SilentLate) begin
      run_until(origin + SilentStart + SilentLateSpan);
      for (int h = 0; h < silent; h++) credit_hold[h] = 1'b1;
      silent_watch_hosts = silent;
      held_text = "";
      for (int h = 0; h < silent; h++) held_text = {held_text, $sformatf(" %0d", outstanding[h])};
      $display("[%0d] %s: hosts 0 to %0d stop giving response credits, outstanding:%s", cycle,
               test_name, silent - 1, held_text);
    end
    run_until(origin + SilentMeasureStart);
    for (int h = 0; h < NumHosts; h++) begin
      hold_start[h] = rsp_count[h];
      lat_mark[h] = rd_lat_sum[h];
      count_mark[h] = rd_lat_count[h];
    end
    run_counting(origin + SilentMeasureEnd, silent, hold_rd_ctx, hold_wr_ctx, hold_rd_most,
                 hold_wr_most);
    for (int h = silent; h < NumHosts; h++) hold_count += rsp_count[h] - hold_start[h];
    hold_rate = real'(hold_count) / span_hold;
    hold_age = read_age(silent, lat_mark, count_mark);

    // Report each host and compare the rates
    for (int h = 0; h < NumHosts; h++) begin
      $display("%s: host %0d %.3f responses per cycle alone, %.3f beside the silent hosts, %0d outstanding",
               test_name, h, real'(base_end[h] - base_start[h]) / span_base,
               real'(rsp_count[h] - hold_start[h]) / span_hold, outstanding[h]);
    end
    if (read_pct > 0) begin
      $display("%s: hosts %0d to %0d, mean read age %.1f cycles alone, %.1f beside the silent hosts",
               test_name, silent, NumHosts - 1, base_age, hold_age);
    end

    // Report the contexts held per host and subchannel
    for (int h = 0; h < silent; h++) begin
      for (int s = 0; s < NumSubch; s++) begin
        silent_rd_ctx += host_subch_ar[h][s] - host_subch_rd_rsp[h][s];
        silent_wr_ctx += host_subch_aw[h][s] - host_subch_wr_rsp[h][s];
      end
    end
    $display("%s: hosts %0d to %0d hold %.1f read and %.1f write contexts per subch alone (most %0d and %0d)",
             test_name, silent, NumHosts - 1, base_rd_ctx, base_wr_ctx, base_rd_most,
             base_wr_most);
    $display("%s: hosts %0d to %0d hold %.1f read and %.1f write contexts per subch beside the silent hosts (most %0d and %0d)",
             test_name, silent, NumHosts - 1, hold_rd_ctx, hold_wr_ctx, hold_rd_most,
             hold_wr_most);
    $display("%s: hosts 0 to %0d hold %.1f read and %.1f write contexts per subch at the end, %0d commands of no open extent",
             test_name, silent - 1, real'(silent_rd_ctx) / real'(silent * NumSubch),
             real'(silent_wr_ctx) / real'(silent * NumSubch), unowned_cmds);

    // Report what each stopped host held when the block had spent its credits
    for (int h = 0; h < silent_watch_hosts; h++) begin
      if (silent_empty_cycle[h] >= 0) begin
        $display(
            "%s: host %0d held %0d requests when its last credit was spent, in cycle %0d of the test",
            test_name, h, silent_empty_held[h], silent_empty_cycle[h] - origin);
      end else begin
        $display("%s: host %0d still has %0d response credits in the block", test_name, h,
                 rsp_given[h]);
      end
      if (silent_fill_least > 0 && (silent_empty_cycle[h] < 0 ||
                                    silent_empty_held[h] < silent_fill_least)) begin
        tb_error($sformatf(
                 "%s: host %0d held %0d requests when its credits ran out, the fill needs at least %0d",
                 test_name,
                 h,
                 silent_empty_held[h],
                 silent_fill_least
                 ));
      end
    end

    change = (base_rate > 0.0) ? 100.0 * (hold_rate / base_rate - 1.0) : 0.0;
    if (change < 0.0) begin
      change = -change;
      direction = "lower";
    end
    $display(
        "%s: hosts %0d to %0d, %.3f responses per cycle alone, %.3f beside %0d silent hosts, %.1f%% %s (at least %.3f)",
        test_name, silent, NumHosts - 1, base_rate, hold_rate, silent, change, direction,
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

    // Check that the silent hosts reached memory on their own subchannels alone
    for (int h = 0; h < silent; h++) begin
      for (int s = 0; s < NumSubch; s++) begin
        if (!silent_mask[s] && host_subch_ar[h][s] + host_subch_aw[h][s] != 0) begin
          tb_error($sformatf("%s: silent host %0d sent %0d commands to subch %0d, outside mask 0x%0h",
                             test_name, h, host_subch_ar[h][s] + host_subch_aw[h][s], s,
                             silent_mask));
        end
      end
    end

    // Give the silent hosts their credits and check every held response
    silent_trickle_hosts = 0;
    silent_watch_hosts = 0;
    watchdog_limit = WatchdogLimit;
    $display("[%0d] %s: every host returns its response credits", cycle, test_name);
    drain();
  endtask

  // Contexts of one kind that an open host alone on a subchannel can hold under a cap. With L
  // host contexts and N hosts it can always take K = (L + N) / (2N), and more only while it
  // holds fewer than its most, the larger of K and the smaller of (L + 1) / 2 and L - (N - 1)K,
  // and more are free than the other hosts can still take to reach their K.
  function automatic int ctx_share(int cap, int host_ctx);
    int kept = (host_ctx + NumHosts) / (2 * NumHosts);
    int others = (NumHosts - 1) * kept;
    int half = (host_ctx + 1) / 2;
    int most = (half < host_ctx - others) ? half : host_ctx - others;
    int limit = (cap < host_ctx) ? cap : host_ctx;
    int held = 0;
    if (most < kept) most = kept;
    while (held < limit && (held < kept || (held < most && host_ctx - held > others))) begin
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

  localparam int HeldExtra = 2;
  localparam int HeldLate = 8;
  localparam int HeldSingles = 4;
  localparam int HeldLatency = 800;
  localparam int HeldSpendLatency = 20;
  localparam longint HeldQuiet = 100;
  localparam longint HeldLimit = 4000;
  localparam longint HeldSlack = 20;
  localparam longint HeldLag = 40;
  localparam longint HeldCreditLimit = 400;

  // The held subchannel (0) and the one whose reads spend the credits (1), and the round's
  // counts on them: commands of the round's kind on the first and of both kinds on the
  // second, and the requests answered from each
  int held_subch[2];
  longint held_cmd_base[2];
  longint held_rsp_base[2];
  longint held_sent_base;
  longint held_cmds[2];
  longint held_answered[2];
  longint held_sent;
  int held_now;
  int held_ready;
  int held_peak;
  longint held_last_cmd;
  longint held_last_rsp;

  // Run until the host's commands and responses have been still for HeldQuiet cycles, and with
  // returned set, also every line or B of the held subchannel back for as long, so the last of
  // them has reached the return buffer's lists. A context frees a few cycles before its
  // response reaches the host port, so the contexts held are compared with the share only
  // once no response has appeared for HeldSlack cycles.
  task automatic held_settle(int host, bit write, int share, bit returned, string label);
    longint start = cycle;
    longint still = 0;
    longint seen_cmds[2];
    longint seen_sent;
    int open_cmds;
    bit first = 1'b1;
    string kind = "read";
    if (write) kind = "write";
    forever begin
      // Count the round so far
      held_cmds[0] = (write ? host_aw_total[held_subch[0]] : host_ar_total[held_subch[0]]) -
          held_cmd_base[0];
      held_cmds[1] = host_ar_total[held_subch[1]] + host_aw_total[held_subch[1]] -
          held_cmd_base[1];
      held_answered[0] = (write ? host_subch_wr_rsp[host][held_subch[0]] :
                                  host_subch_rd_rsp[host][held_subch[0]]) - held_rsp_base[0];
      held_answered[1] = host_subch_rd_rsp[host][held_subch[1]] +
          host_subch_wr_rsp[host][held_subch[1]] - held_rsp_base[1];
      held_sent = rsp_count[host] - held_sent_base;
      open_cmds = write ? host_wr_open[held_subch[0]] : host_rd_open[held_subch[0]];
      held_now = int'(held_cmds[0] - held_answered[0]);
      held_ready = held_now - open_cmds;

      // Note changes and the most held
      if (!first && (held_cmds[0] != seen_cmds[0] || held_cmds[1] != seen_cmds[1])) begin
        held_last_cmd = cycle;
      end
      if (!first && held_sent != seen_sent) held_last_rsp = cycle;
      still = (!first && held_cmds[0] == seen_cmds[0] && held_cmds[1] == seen_cmds[1] &&
               held_sent == seen_sent && (!returned || open_cmds == 0)) ? still + 1 : 0;
      if (cycle - held_last_rsp >= HeldSlack && held_now > held_peak) held_peak = held_now;
      seen_cmds = held_cmds;
      seen_sent = held_sent;
      first = 1'b0;
      if (still >= HeldQuiet || cycle - start >= HeldLimit) break;
      run_cycles(1);
    end

    $display("[%0d] %s %s: host %0d holds %0d %s contexts on subch %0d, %0d returned and unsent, most held %0d (share %0d), %0d commands on subch %0d, %0d sent, %0d credits held",
             cycle, test_name, label, host, held_now, kind, held_subch[0], held_ready, held_peak,
             share, held_cmds[1], held_subch[1], held_sent, rsp_given[host]);
    if (still < HeldQuiet) begin
      tb_error($sformatf("%s %s: host %0d not still after %0d cycles, %0d commands open on subch %0d",
                         test_name, label, host, HeldLimit, open_cmds, held_subch[0]));
    end
    if (held_peak > share) begin
      tb_error($sformatf("%s %s: host %0d held %0d %s contexts on subch %0d, share %0d", test_name,
                         label, host, held_peak, kind, held_subch[0], share));
    end else begin
      tb_pass();
    end
  endtask

  // One host fills its share of one kind on the held subchannel, whose memory is slow enough
  // that no line or B returns before the host closes. The block holds all its response
  // credits meanwhile, so the host is open. Reads of the other subchannel, on a fast memory,
  // then spend every credit and close the host. Once the share has returned it must be whole,
  // with none of it sent, and requests queued behind the closed host may take only the tracker
  // entries left of its reserved ones. Single credits then open the host briefly, and the rest
  // are given at the end with every request answered once.
  task automatic held_round(int host, bit write, int share, string label);
    hf_opcode_e opcode = write ? HF_OP_WR : HF_OP_RD;
    longint start;
    longint sent_before;
    longint cmds_before[2];
    longint answered_before[2];
    int credits;
    int pushed = 0;
    int admit;
    string list = "ready lines";
    if (write) list = "completions";

    // Make the held subchannel slow and the other one fast
    silent_memory(HeldSpendLatency, 0);
    rd_latency[held_subch[0]] = HeldLatency;
    wr_latency[held_subch[0]] = HeldLatency;

    // Let the block hold every response credit, then hold back the rest
    credit_hold[host] = 1'b0;
    credit_pct[host] = 100;
    start = cycle;
    while (rsp_given[host] < RspCreditMax && cycle - start < HeldCreditLimit) run_cycles(1);
    credit_hold[host] = 1'b1;
    run_cycles(2);
    credits = rsp_given[host];
    $display("[%0d] %s %s: host %0d stops giving response credits, the block holds %0d", cycle,
             test_name, label, host, credits);
    if (credits != RspCreditMax) begin
      tb_error($sformatf("%s %s: host %0d gave %0d response credits, expected %0d", test_name,
                         label, host, credits, RspCreditMax));
    end

    // Take the round's bases
    held_cmd_base[0] = write ? host_aw_total[held_subch[0]] : host_ar_total[held_subch[0]];
    held_cmd_base[1] = host_ar_total[held_subch[1]] + host_aw_total[held_subch[1]];
    held_rsp_base[0] = write ? host_subch_wr_rsp[host][held_subch[0]] :
                               host_subch_rd_rsp[host][held_subch[0]];
    held_rsp_base[1] = host_subch_rd_rsp[host][held_subch[1]] +
        host_subch_wr_rsp[host][held_subch[1]];
    held_sent_base = rsp_count[host];
    held_peak = 0;
    held_last_cmd = cycle;
    held_last_rsp = cycle;
    watchdog_limit = 4 * HeldLimit;

    // Open one share and a few more while the host is open
    for (int i = 0; i < share + HeldExtra; i++) push(host, opcode, any_line(held_subch[0]));
    pushed += share + HeldExtra;
    held_settle(host, write, share, 1'b0, {label, ", one share"});
    if (held_cmds[0] != share || held_ready != 0 || held_sent != 0 || rsp_given[host] != credits)
    begin
      tb_error($sformatf("%s %s: %0d commands on subch %0d, %0d returned, %0d sent, %0d credits held, expected %0d, 0, 0 and %0d",
                         test_name, label, held_cmds[0], held_subch[0], held_ready, held_sent,
                         rsp_given[host], share, credits));
    end else begin
      tb_pass();
    end

    // Spend the credits on reads of the fast subchannel, which closes the host. None of the
    // share may have returned yet, or the test itself is wrong.
    for (int i = 0; i < credits; i++) push(host, HF_OP_RD, any_line(held_subch[1]));
    pushed += credits;
    held_settle(host, write, share, 1'b0, {label, ", credits spent"});
    if (held_cmds[1] != credits || held_answered[1] != credits || held_sent != credits ||
        rsp_given[host] != 0 || held_cmds[0] != share || held_ready != 0) begin
      tb_error($sformatf("%s %s: %0d reads on subch %0d, %0d answered, %0d sent, %0d credits held, %0d commands on subch %0d with %0d returned, expected %0d, %0d, %0d, 0, %0d and 0",
                         test_name, label, held_cmds[1], held_subch[1], held_answered[1],
                         held_sent, rsp_given[host], held_cmds[0], held_subch[0], held_ready,
                         credits, credits, credits, share));
    end else begin
      tb_pass();
    end

    // Queue more requests behind the closed host on the fast subchannel. They may take only the
    // tracker entries left of the reserved ones, and the host keeps a context for each there.
    admit = int'(Cfg.TrkReserved) - (share + HeldExtra);
    if (admit < 0) admit = 0;
    if (admit > HeldLate) admit = HeldLate;
    for (int i = 0; i < HeldLate; i++) push(host, opcode, any_line(held_subch[1]));
    pushed += HeldLate;

    // Wait for every line or B of the share
    held_settle(host, write, share, 1'b1, {label, ", returned"});
    $display("[%0d] %s %s: host %0d filled %0d of %0d %s on subch %0d, %0d of %0d queued requests taken on subch %0d",
             cycle, test_name, label, host, held_ready, share, list, held_subch[0],
             held_cmds[1] - credits, HeldLate, held_subch[1]);
    if (held_cmds[0] != share || held_now != share || held_ready != share ||
        held_sent != credits || rsp_given[host] != 0 || held_cmds[1] != credits + admit) begin
      tb_error($sformatf("%s %s: host %0d holds %0d with %0d returned after %0d commands, %0d sent, %0d credits held, %0d of the queued requests taken, expected %0d, %0d, %0d, %0d, 0 and %0d",
                         test_name, label, host, held_now, held_ready, held_cmds[0], held_sent,
                         rsp_given[host], held_cmds[1] - credits, share, share, share, credits,
                         admit));
    end else begin
      tb_pass();
    end

    // Give single credits. Each opens the host until a response takes it, and nothing may
    // start later than HeldLag cycles after that response.
    for (int i = 0; i < HeldSingles; i++) begin
      sent_before = held_sent;
      cmds_before = held_cmds;
      answered_before = held_answered;
      @(negedge clk);
      credit_hold[host] = 1'b0;
      @(negedge clk);
      credit_hold[host] = 1'b1;
      held_settle(host, write, share, 1'b0, $sformatf("%s, credit %0d", label, i + 1));
      $display("[%0d] %s %s, credit %0d: answered %0d on subch %0d and %0d on subch %0d, then %0d and %0d new commands there, the last %0d cycles after the response",
               cycle, test_name, label, i + 1, held_answered[0] - answered_before[0],
               held_subch[0], held_answered[1] - answered_before[1], held_subch[1],
               held_cmds[0] - cmds_before[0], held_cmds[1] - cmds_before[1],
               held_last_cmd - held_last_rsp);
      if (held_sent != sent_before + 1 || rsp_given[host] != 0 ||
          ((held_cmds[0] != cmds_before[0] || held_cmds[1] != cmds_before[1]) &&
           held_last_cmd > held_last_rsp + HeldLag)) begin
        tb_error($sformatf("%s %s, credit %0d: %0d sent, %0d credits held, last command %0d cycles after the response, expected %0d, 0 and at most %0d",
                           test_name, label, i + 1, held_sent, rsp_given[host],
                           held_last_cmd - held_last_rsp, sent_before + 1, HeldLag));
      end else begin
        tb_pass();
      end
    end

    // Give the credits and check that every request is answered once
    credit_hold[host] = 1'b0;
    credit_pct[host] = 100;
    wait_host_idle(host);
    watchdog_limit = WatchdogLimit;
    $display("[%0d] %s %s: %0d of %0d requests answered after the credits", cycle, test_name,
             label, rsp_count[host] - held_sent_base, pushed);
    if (rsp_count[host] - held_sent_base != longint'(pushed) || outstanding[host] != 0) begin
      tb_error($sformatf("%s %s: host %0d got %0d responses to %0d requests, %0d outstanding",
                         test_name, label, host, rsp_count[host] - held_sent_base, pushed,
                         outstanding[host]));
    end else begin
      tb_pass();
    end
  endtask

  // Fill one host's ready list and completion queue on one subchannel, then again to show
  // that no context was lost. At the reset cap the share is the cap, below the list depth.
  // The credits are spent on the next subchannel.
  task automatic test_ctx_held();
    longint origin;
    int host = int'(rng_below(rng, NumHosts));
    int subch = int'(rng_below(rng, NumSubch));
    int host_rd = int'(Cfg.RdCtx - Cfg.RdCtxRsv);
    int host_wr = int'(Cfg.WrCtx - Cfg.WrCtxRsv);
    logic [31:0] reset_cap = reg_table[reg_offset("CTX_CAP")].reset_value;
    logic [31:0] rd_mask = reg_const("HF_PMC_CTX_CAP_RD_MASK");
    logic [31:0] wr_mask = reg_const("HF_PMC_CTX_CAP_WR_MASK");
    int share_rd = ctx_share(int'(rd_mask >> reg_const("HF_PMC_CTX_CAP_RD_SHIFT")), host_rd);
    int share_wr = ctx_share(int'(wr_mask >> reg_const("HF_PMC_CTX_CAP_WR_SHIFT")), host_wr);

    // Largest caps, the other hosts idle
    held_subch[0] = subch;
    held_subch[1] = (subch + 1) % NumSubch;
    silent_memory(HeldSpendLatency, 0);
    wait_partition_load(origin);
    silent_settings(1'b1, rd_mask | wr_mask);
    $display("[%0d] %s: host %0d held on subch %0d with a %0d-cycle memory, credits spent on subch %0d",
             cycle, test_name, host, held_subch[0], HeldLatency, held_subch[1]);
    $display("[%0d] %s: shares %0d reads and %0d writes, %0d and %0d at the reset CTX_CAP 0x%08x",
             cycle, test_name, share_rd, share_wr,
             ctx_share(int'((reset_cap & rd_mask) >> reg_const("HF_PMC_CTX_CAP_RD_SHIFT")), host_rd),
             ctx_share(int'((reset_cap & wr_mask) >> reg_const("HF_PMC_CTX_CAP_WR_SHIFT")), host_wr),
             reset_cap);

    held_round(host, 1'b0, share_rd, "reads");
    held_round(host, 1'b1, share_wr, "writes");
    held_round(host, 1'b0, share_rd, "reads again");
    held_round(host, 1'b1, share_wr, "writes again");
  endtask

  // Silent hosts beside full-rate hosts of the same traffic on the busy memory, with the
  // silent hosts' credits given as the mode says
  task automatic test_silent_busy(int silent, int read_pct, silent_credit_e credit_mode);
    test_silent(silent, read_pct, read_pct, SilentBusyLatency, 0, 100, 1'b0, 0, credit_mode);
  endtask

  // The same with a fill phase before the silent hosts' first responses
  task automatic test_silent_fill(int silent, int read_pct);
    silent_fill_latency = SilentFillLatency;
    silent_fill_span = SilentFillSpan;
    silent_fill_least = SilentFillLeast;
    test_silent_busy(silent, read_pct, SilentFirstOnly);
    silent_fill_span  = 0;
    silent_fill_least = 0;
  endtask

  // Silent hosts that give some response credits, set by plusargs: +silent_mode=first, late or
  // trickle, +silent_hosts, +silent_read (percent, both kinds of host) and +silent_period
  task automatic test_silent_probe();
    string mode = "first";
    int hosts = 4;
    int read_pct = 100;
    silent_credit_e credit_mode;
    void'($value$plusargs("silent_mode=%s", mode));
    void'($value$plusargs("silent_hosts=%d", hosts));
    void'($value$plusargs("silent_read=%d", read_pct));
    void'($value$plusargs("silent_period=%d", silent_trickle_period));
    case (mode)
      "first": credit_mode = SilentFirstOnly;
      "late": credit_mode = SilentLate;
      "trickle": credit_mode = SilentTrickle;
      default: begin
        tb_error($sformatf("%s: unknown silent mode %s", test_name, mode));
        return;
      end
    endcase
    test_silent(hosts, read_pct, read_pct, SilentBusyLatency, 0, 100, 1'b0, 0, credit_mode);
  endtask
