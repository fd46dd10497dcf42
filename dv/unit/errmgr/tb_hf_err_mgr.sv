// Error manager testbench

module tb_hf_err_mgr;
  import hf_pkg::*;
  import errmgr_model_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int NumEvSrc = 2;
  localparam int Subch = int'(Cfg.NumSubch);
  localparam int Hosts = int'(Cfg.NumHosts);
  localparam int DevTotal = Subch * HF_RANKS * HF_DEVICES;
  localparam int RankTotal = Subch * HF_RANKS;
  localparam int PoisonDepth = int'(Cfg.PoisonDepth);
  localparam int EventDepth = int'(Cfg.EventDepth);
  localparam int MaxReports = 30;
  localparam int ThresholdOff = 65535;

  // DUT connections
  logic clk;
  logic rst_n;
  hf_rt_cfg_t rt_cfg;
  logic [Subch-1:0] rec_valid;
  hf_corr_rec_t [Subch-1:0] rec;
  logic [Subch-1:0] wr_err_valid;
  logic [Subch-1:0][HF_HOST_W-1:0] wr_err_host;
  logic [Hosts-1:0] viol_valid;
  hf_viol_t [Hosts-1:0] viol;
  logic [NumEvSrc-1:0] ev_valid;
  hf_event_t [NumEvSrc-1:0] ev;
  logic [Subch-1:0][HF_RANKS-1:0] failed;
  logic [Subch-1:0][HF_RANKS-1:0][HF_DEV_W-1:0] failed_dev;
  logic spare_valid;
  hf_spare_req_t spare;
  logic spare_ready;
  logic evq_pop;
  logic evq_valid;
  hf_event_t evq_head;
  logic evq_overflow;
  logic [6:0] evq_count;
  logic [8:0] poison_count;
  logic poison_full;
  logic stat_rd;
  logic [1:0] stat_sel;
  logic [8:0] stat_idx;
  logic [31:0] stat_data;
  logic msi_valid;
  logic [HF_MSI_DATA_W-1:0] msi_data;
  logic msi_ready;

  hf_err_mgr #(
      .Cfg     (Cfg),
      .NumEvSrc(NumEvSrc)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rt_cfg_i      (rt_cfg),
      .rec_valid_i   (rec_valid),
      .rec_i         (rec),
      .wr_err_valid_i(wr_err_valid),
      .wr_err_host_i (wr_err_host),
      .viol_valid_i  (viol_valid),
      .viol_i        (viol),
      .ev_valid_i    (ev_valid),
      .ev_i          (ev),
      .failed_o      (failed),
      .failed_dev_o  (failed_dev),
      .spare_valid_o (spare_valid),
      .spare_o       (spare),
      .spare_ready_i (spare_ready),
      .evq_pop_i     (evq_pop),
      .evq_valid_o   (evq_valid),
      .evq_head_o    (evq_head),
      .evq_overflow_o(evq_overflow),
      .evq_count_o   (evq_count),
      .poison_count_o(poison_count),
      .poison_full_o (poison_full),
      .stat_rd_i     (stat_rd),
      .stat_sel_i    (stat_sel),
      .stat_idx_i    (stat_idx),
      .stat_data_o   (stat_data),
      .msi_valid_o   (msi_valid),
      .msi_data_o    (msi_data),
      .msi_ready_i   (msi_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Results
  int passed;
  int failed_checks;
  int cycle;
  string test_name;
  errmgr_model model;

  // Software side: pops, MSI and sparing handshakes
  int pop_pct;
  int pop_delay;
  int pop_wait;
  bit pop_armed;
  hf_event_t armed_event;
  bit armed_overflow;
  int msi_ready_pct;
  int spare_ready_pct;
  bit ordered;
  bit popped_pending;
  hf_event_t popped_event;
  bit popped_overflow;
  int popped_total;
  int lost_group[Groups];
  bit lost_saturated[Groups];
  int lost_total;
  bit lost_total_saturated;
  int overflow_records;
  int overflow_records_drained;
  int msi_count;
  int spare_count;

  // MSI reference state
  bit ref_msi_valid;
  bit ref_msi_pending;
  logic [HF_MSI_DATA_W-1:0] ref_msi_data;
  bit prev_valid;
  bit prev_popped;
  bit cyc_valid;
  bit cyc_pop;
  bit cyc_msi_ready;
  bit cyc_spare_valid;
  bit cyc_spare_ready;
  hf_spare_req_t cyc_spare;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed_checks++;
      if (failed_checks <= MaxReports) $display("errmgr: FAIL [%s] %s", test_name, message);
    end
  endfunction

  function automatic int urand(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // Drop all input pulses
  task automatic clear_inputs();
    rec_valid = '0;
    wr_err_valid = '0;
    viol_valid = '0;
    ev_valid = '0;
    stat_rd = 1'b0;
  endtask

  // Match a popped record against the model's expected events
  function automatic void take_popped(hf_event_t head, bit overflow);
    int found;
    popped_total++;
    if (head.kind == HF_EV_OVERFLOW) begin
      check(overflow, "overflow record popped without evq_overflow_o");
      overflow_records++;
      for (int g = 0; g < Groups; g++) begin
        int count;
        count = int'(head.info[4*g+:4]);
        lost_group[g] += count;
        if (count == 15) lost_saturated[g] = 1;
      end
      lost_total += int'(head.hosts);
      if (head.hosts == 8'hff) lost_total_saturated = 1;
      return;
    end
    check(!overflow, $sformatf("evq_overflow_o set on %s", event_text(head)));
    found = -1;
    if (ordered) begin
      if (model.events.size() > 0 && model.events[0] == head) found = 0;
    end else begin
      foreach (model.events[i]) begin
        if (model.events[i] == head) begin
          found = i;
          break;
        end
      end
    end
    if (found >= 0) begin
      model.events.delete(found);
      check(1, "");
    end else begin
      check(0, $sformatf(
            "unexpected event %s (expected first %s)",
            event_text(
                head
            ),
            model.events.size() > 0 ? event_text(
                model.events[0]
            ) : "none"
            ));
    end
  endfunction

  // MSI rule, evaluated on the values of the cycle that just ended. The
  // settings are changed only between a falling edge and the next rising
  // edge, so they still hold the sampled values here.
  function automatic void check_msi();
    bit request;
    bit issue;
    request = cyc_valid && (!prev_valid || prev_popped);
    issue   = !ref_msi_valid && rt_cfg.msi_en && cyc_valid && (ref_msi_pending || request);
    if (ref_msi_valid && cyc_msi_ready) msi_count++;
    ref_msi_pending = !ref_msi_valid && !issue && cyc_valid && (ref_msi_pending || request);
    if (issue) begin
      ref_msi_valid = 1;
      ref_msi_data  = rt_cfg.msi_data;
    end else if (cyc_msi_ready) begin
      ref_msi_valid = 0;
    end
    prev_popped = cyc_pop && cyc_valid;
    prev_valid  = cyc_valid;
    check(msi_valid == ref_msi_valid, $sformatf(
          "msi_valid_o %0d, expected %0d", msi_valid, ref_msi_valid));
    if (ref_msi_valid) begin
      check(msi_data == ref_msi_data, $sformatf(
            "msi_data_o %08h, expected %08h", msi_data, ref_msi_data));
    end
  endfunction

  // Sparing handshake and payload stability
  function automatic void check_spare();
    if (cyc_spare_valid && cyc_spare_ready) begin
      int found;
      found = -1;
      spare_count++;
      foreach (model.spares[i]) begin
        if (model.spares[i].subch == cyc_spare.subch && model.spares[i].rank == cyc_spare.rank &&
            model.spares[i].dev == cyc_spare.dev) begin
          found = i;
          break;
        end
      end
      check(
          found >= 0, $sformatf(
          "unexpected spare request s%0d r%0d d%0d", cyc_spare.subch, cyc_spare.rank, cyc_spare.dev
          ));
      if (found >= 0) model.spares.delete(found);
    end else if (cyc_spare_valid) begin
      check(spare_valid && spare == cyc_spare, "spare request changed before ready");
    end
  endfunction

  // One clock: the inputs set before this call are sampled, then the
  // software side reacts to the outputs and the pulses are cleared
  task automatic tick();
    @(negedge clk);
    if (rst_n) begin
      if (popped_pending) take_popped(popped_event, popped_overflow);
      check_msi();
      check_spare();
    end
    popped_pending = 0;
    clear_inputs();

    // Record the values this cycle will sample
    evq_pop = 1'b0;
    if (rst_n && pop_armed) begin
      if (pop_wait > 0) begin
        pop_wait--;
      end else begin
        // Pop the head read some cycles before, as register software does
        check(evq_valid && evq_head == armed_event && evq_overflow == armed_overflow, $sformatf(
              "head %s changed to %s before its pop", event_text(armed_event), event_text(evq_head)
              ));
        evq_pop = 1'b1;
        popped_pending = 1;
        popped_event = armed_event;
        popped_overflow = armed_overflow;
        pop_armed = 0;
      end
    end else if (rst_n && evq_valid && chance(pop_pct)) begin
      if (pop_delay == 0) begin
        evq_pop = 1'b1;
        popped_pending = 1;
        popped_event = evq_head;
        popped_overflow = evq_overflow;
      end else begin
        pop_armed = 1;
        pop_wait = pop_delay;
        armed_event = evq_head;
        armed_overflow = evq_overflow;
      end
    end
    msi_ready = chance(msi_ready_pct);
    spare_ready = chance(spare_ready_pct);
    cyc_valid = evq_valid;
    cyc_pop = evq_pop;
    cyc_msi_ready = msi_ready;
    cyc_spare_valid = spare_valid;
    cyc_spare_ready = spare_ready;
    cyc_spare = spare;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // Stimulus helpers, called between ticks
  function automatic hf_corr_rec_t make_rec(int rank, int line_low, hf_kind_e kind, int host);
    hf_corr_rec_t value;
    value = '0;
    value.kind = kind;
    value.host = HF_HOST_W'(host);
    value.line = {HF_RANK_W'(rank), HF_RANK_LINE_W'(line_low)};
    return value;
  endfunction

  task automatic send_rec(int subch, hf_corr_rec_t value);
    rec_valid[subch] = 1'b1;
    rec[subch] = value;
    model.record(subch, value);
  endtask

  task automatic send_corr(int subch, int rank, int dev, int count, bit failed_only = 0);
    hf_corr_rec_t value;
    value = make_rec(rank, urand(0, 1 << 20), HF_KIND_HOST, urand(0, Hosts - 1));
    value.dev_count[dev] = HF_DEV_CNT_W'(count);
    value.failed_only = failed_only;
    send_rec(subch, value);
  endtask

  task automatic send_wr_err(int subch, int host);
    wr_err_valid[subch] = 1'b1;
    wr_err_host[subch]  = HF_HOST_W'(host);
    model.write_error(subch, host);
  endtask

  task automatic send_viol(int host, bit write, int subch, logic [HF_SUB_LINE_W-1:0] line);
    viol_valid[host] = 1'b1;
    viol[host].write = write;
    viol[host].subch = HF_SUBCH_W'(subch);
    viol[host].line  = line;
    model.violation(host, viol[host]);
  endtask

  task automatic send_unit_event(int source, hf_event_e kind);
    hf_event_t value;
    value = '0;
    value.kind = kind;
    value.subch = HF_SUBCH_W'(urand(0, Subch - 1));
    value.rank = HF_RANK_W'(urand(0, 3));
    value.dev = HF_DEV_W'(urand(0, 9));
    value.hosts = 8'($urandom);
    value.info = $urandom;
    ev_valid[source] = 1'b1;
    ev[source] = value;
    model.unit_event(value);
  endtask

  function automatic hf_corr_rec_t random_rec(int subch, int uncorr_pct, int axi_pct,
                                              int failed_only_pct);
    hf_corr_rec_t value;
    int devices;
    value = make_rec(urand(0, 3), urand(0, (1 << 30) - 1), hf_kind_e'(urand(0, 3)),
                     urand(0, Hosts - 1));
    value.demand = value.kind == HF_KIND_SCRUB && chance(50);
    if (chance(axi_pct)) begin
      value.axi_err = 1'b1;
    end else if (chance(uncorr_pct)) begin
      value.uncorr = 1'b1;
    end else begin
      devices = chance(20) ? urand(1, 8) : urand(1, 2);
      for (int i = 0; i < devices; i++) value.dev_count[urand(0, 9)] = HF_DEV_CNT_W'(urand(1, 8));
      value.failed_only = chance(failed_only_pct);
    end
    return value;
  endfunction

  // Indirect read, one every second cycle as the register block issues them
  task automatic stat_read(int sel, int index, output logic [31:0] data);
    stat_rd  = 1'b1;
    stat_sel = 2'(sel);
    stat_idx = 9'(index);
    tick();
    data = stat_data;
    tick();
  endtask

  task automatic check_counters();
    logic [31:0] data;
    int errors;
    errors = 0;
    for (int d = 0; d < DevTotal; d++) begin
      stat_read(0, d, data);
      if (data != 32'(model.corr[d])) begin
        errors++;
        check(0, $sformatf("DEV_CORR[%0d] %0d, expected %0d", d, data, model.corr[d]));
      end
      stat_read(1, d, data);
      if (data != {16'(model.bucket[d]), 16'(model.uncorr[d])}) begin
        errors++;
        check(0, $sformatf(
              "DEV_UNCORR[%0d] bucket %0d uncorr %0d, expected %0d %0d",
              d,
              data[31:16],
              data[15:0],
              model.bucket[d],
              model.uncorr[d]
              ));
      end
    end
    check(errors == 0, "device counters");
    for (int r = 0; r < RankTotal; r++) begin
      check(failed[r/4][r%4] == model.failed[r], $sformatf("failed_o of rank %0d", r));
      if (model.failed[r]) begin
        check(int'(failed_dev[r/4][r%4]) == model.failed_dev[r], $sformatf(
              "failed_dev_o of rank %0d is %0d, expected %0d",
              r,
              failed_dev[r/4][r%4],
              model.failed_dev[r]
              ));
      end
    end
  endtask

  task automatic check_poison(bit as_set);
    logic [31:0] line;
    logic [31:0] info;
    poison_entry_t expected[$];
    expected = model.poison;
    check(int'(poison_count) == model.poison.size(), $sformatf(
          "poison_count_o %0d, expected %0d", poison_count, model.poison.size()));
    check(poison_full == (model.poison.size() == PoisonDepth), "poison_full_o");
    for (int i = 0; i < PoisonDepth + 4; i++) begin
      stat_read(2, i, line);
      stat_read(3, i, info);
      if (i >= model.poison.size()) begin
        check(line == 0 && info == 0, $sformatf(
              "poison entry %0d beyond the count reads %h %h", i, line, info));
      end else if (!as_set) begin
        check(info == {1'b1, 28'h0, model.poison[i].subch} && line == model.poison[i].line,
              $sformatf(
              "poison entry %0d reads %h %h, expected s%0d %h",
              i,
              line,
              info,
              model.poison[i].subch,
              model.poison[i].line
              ));
      end else begin
        int found;
        found = -1;
        foreach (expected[k]) begin
          if (info == {1'b1, 28'h0, expected[k].subch} && line == expected[k].line) begin
            found = k;
            break;
          end
        end
        check(found >= 0, $sformatf("poison entry %0d reads %h %h, not expected", i, line, info));
        if (found >= 0) expected.delete(found);
      end
    end
    stat_read(3, 511, info);
    check(info == 0, "poison entry 511 reads nonzero");
  endtask

  // Let the unit finish every queued item
  task automatic settle(int count = 600);
    ticks(count);
  endtask

  // Pop everything and compare what was lost with the overflow records
  task automatic drain_and_account();
    int saved_pct;
    int remaining[Groups];
    int remaining_total;
    saved_pct = pop_pct;
    settle();
    pop_pct = 100;
    while (evq_valid) tick();
    ticks(4);
    pop_pct = saved_pct;
    check(evq_count == 0 && !evq_overflow, "queue empty after draining");
    foreach (remaining[g]) remaining[g] = 0;
    remaining_total = model.events.size();
    foreach (model.events[i]) remaining[kind_group(model.events[i].kind)]++;
    for (int g = 0; g < Groups; g++) begin
      if (lost_saturated[g]) begin
        check(remaining[g] >= lost_group[g], $sformatf(
              "group %0d: %0d events missing, overflow counts at least %0d",
              g,
              remaining[g],
              lost_group[g]
              ));
      end else begin
        check(remaining[g] == lost_group[g], $sformatf(
              "group %0d: %0d events missing, overflow records count %0d",
              g,
              remaining[g],
              lost_group[g]
              ));
      end
    end
    if (lost_total_saturated) begin
      check(remaining_total >= lost_total, "total of lost events");
    end else begin
      check(remaining_total == lost_total, $sformatf(
            "%0d events missing, overflow totals %0d", remaining_total, lost_total));
    end
    if (remaining_total > 0) begin
      $display("errmgr: [%s] %0d events lost and counted in %0d overflow records", test_name,
               remaining_total, overflow_records - overflow_records_drained);
    end
    overflow_records_drained = overflow_records;
    model.events.delete();
    foreach (lost_group[g]) begin
      lost_group[g] = 0;
      lost_saturated[g] = 0;
    end
    lost_total = 0;
    lost_total_saturated = 0;
  endtask

  function automatic void set_defaults();
    rt_cfg = hf_default_rt_cfg(Cfg);
    rt_cfg.bucket_threshold = HF_BUCKET_W'(ThresholdOff);
    rt_cfg.leak_period = '0;
    rt_cfg.msi_data = 32'hfee0_0000 | 32'($urandom_range(16'hffff));
    model.threshold = ThresholdOff;
    model.spare_en = rt_cfg.spare_en;
    pop_pct = 100;
    pop_delay = 0;
    msi_ready_pct = 100;
    spare_ready_pct = 100;
    ordered = 0;
  endfunction

  function automatic void set_threshold(int value);
    rt_cfg.bucket_threshold = HF_BUCKET_W'(value);
    model.threshold = value;
  endfunction

  function automatic void set_spare_en(bit value);
    rt_cfg.spare_en = value;
    model.spare_en  = value;
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    evq_pop = 1'b0;
    repeat (3) @(negedge clk);
    check(!msi_valid && !evq_valid && !spare_valid && poison_count == 0 && failed == '0,
          "outputs idle in reset");
    model.reset();
    set_defaults();
    popped_pending = 0;
    pop_armed = 0;
    foreach (lost_group[g]) begin
      lost_group[g] = 0;
      lost_saturated[g] = 0;
    end
    lost_total = 0;
    lost_total_saturated = 0;
    ref_msi_valid = 0;
    ref_msi_pending = 0;
    prev_valid = 0;
    prev_popped = 0;
    cyc_valid = 0;
    cyc_pop = 0;
    cyc_spare_valid = 0;
    cyc_spare_ready = 0;
    rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    $display("errmgr: [%s] starting at cycle %0d", name, cycle);
  endtask

  task automatic end_test(int failures_at_start);
    $display("errmgr: [%s] done, %0d failures", test_name, failed_checks - failures_at_start);
  endtask

  // A record and an indirect read in the first cycle after reset
  task automatic test_reset_access();
    int failures_at_start;
    logic [31:0] data;
    failures_at_start = failed_checks;
    begin_test("reset_access");
    apply_reset();
    send_corr(7, 3, 9, 5);
    stat_rd  = 1'b1;
    stat_sel = 2'd1;
    stat_idx = 9'(DevTotal - 1);
    tick();
    check(stat_data == 0, "indirect read in the first cycle after reset");
    settle();
    check_counters();
    check_poison(0);
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Counts, event fields and saturation
  task automatic test_counts();
    int failures_at_start;
    hf_corr_rec_t value;
    failures_at_start = failed_checks;
    begin_test("counts");
    apply_reset();
    ordered = 1;
    ticks(400);

    // Tie between two devices names the lower one
    value = make_rec(0, 'h1234, HF_KIND_HOST, 5);
    value.dev_count[2] = 4'd3;
    value.dev_count[7] = 4'd3;
    send_rec(0, value);
    ticks(20);
    value = make_rec(3, 'h55, HF_KIND_SCRUB, 2);
    value.dev_count[9] = 4'd8;
    value.dev_count[4] = 4'd1;
    send_rec(7, value);
    ticks(20);
    send_corr(7, 3, 9, 2, 1);
    ticks(20);
    value = make_rec(2, 'h777, HF_KIND_RMW, 1);
    value.uncorr = 1'b1;
    send_rec(3, value);
    ticks(20);
    value = make_rec(1, 'h999, HF_KIND_SPARE, 0);
    value.axi_err = 1'b1;
    value.dev_count[3] = 4'd2;
    send_rec(4, value);
    ticks(20);
    send_wr_err(5, 6);
    ticks(20);
    send_viol(3, 1'b1, 6, 32'hc000_0040);
    ticks(20);
    send_unit_event(0, HF_EV_EXT_DONE);
    ticks(20);
    send_unit_event(1, HF_EV_SPARE_DONE);
    ticks(20);
    settle();
    check(model.events.size() == 0, $sformatf("%0d events not seen", model.events.size()));
    check_counters();
    check_poison(0);

    // One single-device record every cycle, counts saturate at 65535
    ordered = 0;
    for (int i = 0; i < 8200; i++) begin
      send_corr(1, 2, 6, 8);
      tick();
    end
    settle();
    check_counters();
    $display("errmgr: [%s] 8200 back-to-back records from one subchannel checked", test_name);

    // One uncorrectable record every cycle is counted in full on every device of its rank
    value = make_rec(1, 'h4321, HF_KIND_HOST, 3);
    value.uncorr = 1'b1;
    for (int i = 0; i < 300; i++) begin
      send_rec(6, value);
      tick();
    end
    settle();
    check_counters();
    $display("errmgr: [%s] 300 back-to-back uncorrectable records from one subchannel checked",
             test_name);
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Bucket crossing, marking, refusal and sparing requests
  task automatic test_marking();
    int failures_at_start;
    failures_at_start = failed_checks;
    begin_test("marking");
    apply_reset();
    ordered = 1;
    spare_ready_pct = 30;
    set_threshold(20);
    ticks(400);

    // Device 3 of subchannel 2 rank 1 crosses on the third record
    for (int i = 0; i < 3; i++) begin
      send_corr(2, 1, 3, 8);
      ticks(12);
    end
    check(failed[2][1] && failed_dev[2][1] == 4'd3, "device 3 marked");

    // A second device of the rank is refused once, the failed one is quiet
    for (int i = 0; i < 4; i++) begin
      send_corr(2, 1, 5, 8);
      ticks(12);
    end
    send_corr(2, 1, 3, 8);
    ticks(12);
    send_corr(2, 1, 3, 8, 1);
    ticks(12);

    // No spare request while sparing is off
    set_spare_en(0);
    for (int i = 0; i < 3; i++) begin
      send_corr(2, 2, 0, 8);
      ticks(12);
    end
    set_spare_en(1);

    // Several ranks queue their requests while the sparing engine is busy
    spare_ready_pct = 0;
    for (int r = 0; r < 6; r++) begin
      send_corr(r, 3, r, 7);
      ticks(12);
      send_corr(r, 3, r, 7);
      ticks(12);
      send_corr(r, 3, r, 7);
      ticks(12);
    end
    ticks(50);
    spare_ready_pct = 50;

    // A lowered threshold marks on the next raise without a new crossing
    send_corr(7, 0, 4, 8);
    ticks(12);
    set_threshold(5);
    send_corr(7, 0, 4, 1);
    ticks(12);
    set_threshold(20);

    // Uncorrectable lines raise no bucket
    for (int i = 0; i < 30; i++) begin
      hf_corr_rec_t value;
      value = make_rec(1, 'h4000 + i, HF_KIND_HOST, 0);
      value.uncorr = 1'b1;
      send_rec(6, value);
      ticks(14);
    end
    settle();
    check(model.events.size() == 0, $sformatf("%0d events not seen", model.events.size()));
    check(model.spares.size() == 0, $sformatf("%0d spare requests not seen", model.spares.size()));
    check_counters();
    $display("errmgr: [%s] %0d spare requests taken", test_name, spare_count);
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Demand scrub records count nothing and raise no event, patrol and sparing records count
  task automatic test_demand();
    int failures_at_start;
    hf_corr_rec_t value;
    failures_at_start = failed_checks;
    begin_test("demand");
    apply_reset();
    ordered = 1;
    spare_ready_pct = 50;
    set_threshold(10);
    ticks(400);

    // A host read and its demand scrub leave device 4 at 6, below the threshold
    value = make_rec(2, 'h2000, HF_KIND_HOST, 6);
    value.dev_count[4] = 4'd6;
    send_rec(3, value);
    ticks(20);
    value.kind = HF_KIND_SCRUB;
    value.demand = 1'b1;
    value.host = '0;
    send_rec(3, value);
    ticks(20);
    settle();
    check(!failed[3][2], "demand scrub left the rank unmarked");
    check_counters();

    // A patrol read of another line is a detection and marks the device
    value.line[HF_RANK_LINE_W-1:0] = 'h2001;
    value.demand = 1'b0;
    send_rec(3, value);
    ticks(20);
    settle();
    check(failed[3][2] && failed_dev[3][2] == 4'd4, "patrol record marked device 4");

    // A sparing read counts as well
    value = make_rec(1, 'h77, HF_KIND_SPARE, 0);
    value.dev_count[8] = 4'd3;
    value.dev_count[1] = 4'd1;
    send_rec(5, value);
    ticks(20);

    // A demand scrub that cannot read its line enters it in the poison list only, and a
    // repeat of the host read's entry is skipped
    value = make_rec(0, 'h3000, HF_KIND_SCRUB, 0);
    value.demand = 1'b1;
    value.uncorr = 1'b1;
    send_rec(1, value);
    ticks(20);
    value = make_rec(0, 'h3001, HF_KIND_HOST, 2);
    value.uncorr = 1'b1;
    send_rec(1, value);
    ticks(20);
    value.kind = HF_KIND_SCRUB;
    value.demand = 1'b1;
    send_rec(1, value);
    ticks(20);
    value = make_rec(3, 'h3002, HF_KIND_SCRUB, 0);
    value.demand = 1'b1;
    value.uncorr = 1'b1;
    value.axi_err = 1'b1;
    send_rec(6, value);
    ticks(20);
    settle();
    check(int'(poison_count) == 3, $sformatf("%0d poison entries, expected 3", poison_count));
    check(model.events.size() == 0, $sformatf("%0d events not seen", model.events.size()));
    check_poison(0);
    check_counters();

    // Demand records every cycle take no input queue room and lose no event
    ordered = 0;
    for (int i = 0; i < 200; i++) begin
      value = make_rec(1, 'h5000 + i, HF_KIND_SCRUB, 0);
      value.demand = 1'b1;
      value.dev_count[i%HF_DEVICES] = 4'd8;
      send_rec(2, value);
      if (i % 8 == 0) send_corr(2, 0, 5, 1);
      tick();
    end
    settle();
    check(lost_total == 0 && !evq_overflow, $sformatf("%0d events lost", lost_total));
    check_counters();
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Leak sweeps on a quiet unit and under a record stream
  task automatic test_leak();
    int failures_at_start;
    int period;
    int start;
    failures_at_start = failed_checks;
    begin_test("leak");
    apply_reset();
    ticks(400);
    for (int i = 0; i < 60; i++) begin
      send_corr(urand(0, Subch - 1), urand(0, 3), urand(0, 9), urand(1, 8));
      ticks(3);
    end
    send_corr(0, 0, 0, 1);
    ticks(3);
    send_corr(0, 0, 1, 8);
    ticks(3);
    send_corr(0, 0, 1, 3);
    settle();
    check_counters();

    // The timer starts from zero when the period is set
    period = 3000;
    rt_cfg.leak_period = HF_PERIOD_W'(period);
    start = cycle + 1;
    for (int k = 1; k <= 3; k++) begin
      while (cycle < start + k * period - 1 + 800) tick();
      model.leak();
      check_counters();
      $display("errmgr: [%s] sweep %0d checked", test_name, k);
    end

    // Failed-only records on all ten devices keep the dispatcher asking for
    // the update slot while the sweep runs
    for (int k = 4; k <= 5; k++) begin
      while (cycle < start + k * period - 1 - 100) tick();
      while (cycle < start + k * period - 1 + 700) begin
        hf_corr_rec_t value;
        value = make_rec(1, urand(0, 4095), HF_KIND_HOST, 0);
        for (int d = 0; d < HF_DEVICES; d++) value.dev_count[d] = 4'd1;
        value.failed_only = 1'b1;
        send_rec(5, value);
        ticks(24);
      end
      while (cycle < start + k * period - 1 + 800) tick();
      model.leak();
      check_counters();
      $display("errmgr: [%s] sweep %0d under load checked", test_name, k);
    end
    rt_cfg.leak_period = '0;
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Poison list order, repeats, and the full list
  task automatic test_poison();
    int failures_at_start;
    hf_corr_rec_t value;
    failures_at_start = failed_checks;
    begin_test("poison");
    apply_reset();
    ordered = 1;
    ticks(400);
    value = make_rec(2, 'h100, HF_KIND_HOST, 0);
    value.uncorr = 1'b1;
    send_rec(1, value);
    ticks(14);
    send_rec(1, value);
    ticks(14);
    value.uncorr  = 1'b0;
    value.axi_err = 1'b1;
    send_rec(1, value);
    ticks(14);
    send_rec(2, value);
    ticks(14);
    send_rec(1, value);
    ticks(14);
    settle();
    check(int'(poison_count) == 3, $sformatf("%0d entries after repeats, expected 3", poison_count
          ));
    check_poison(0);

    // Fill the list and go past it
    for (int i = 0; i < PoisonDepth + 10; i++) begin
      value = make_rec(urand(0, 3), 'h1000 + i, HF_KIND_HOST, 0);
      value.uncorr = chance(70);
      value.axi_err = !value.uncorr;
      send_rec(urand(0, Subch - 1), value);
      ticks(12);
    end
    settle();
    check(poison_full, "poison_full_o after filling the list");
    check(model.events.size() == 0, $sformatf("%0d events not seen", model.events.size()));
    check_poison(0);
    check_counters();
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // The queue fills, its last slot counts the lost events by group
  task automatic test_overflow();
    int failures_at_start;
    hf_event_t expected_first[$];
    int expected_group[Groups];
    int expected_total;
    failures_at_start = failed_checks;
    begin_test("overflow");
    apply_reset();
    ordered = 1;
    pop_pct = 0;
    msi_ready_pct = 40;
    ticks(400);
    for (int i = 0; i < 100; i++) begin
      int pick;
      pick = (i < 70) ? urand(0, 5) : (i < 90 ? 0 : 3);
      case (pick)
        0: send_corr(urand(0, Subch - 1), urand(0, 3), urand(0, 9), urand(1, 8));
        1: begin
          hf_corr_rec_t value;
          value = make_rec(urand(0, 3), urand(0, 4095), HF_KIND_HOST, urand(0, Hosts - 1));
          value.uncorr = 1'b1;
          send_rec(urand(0, Subch - 1), value);
        end
        2: send_viol(urand(0, Hosts - 1), 1'(urand(0, 1)), urand(0, Subch - 1), $urandom);
        3: send_wr_err(urand(0, Subch - 1), urand(0, Hosts - 1));
        4: send_unit_event(urand(0, NumEvSrc - 1), HF_EV_EXT_ERR);
        default: send_unit_event(urand(0, NumEvSrc - 1), HF_EV_SPARE_ERR);
      endcase
      ticks(16);
    end
    settle();

    // The model's first 63 events are stored, the rest are counted
    foreach (expected_group[g]) expected_group[g] = 0;
    expected_total = 0;
    for (int i = EventDepth - 1; i < model.events.size(); i++) begin
      expected_group[kind_group(model.events[i].kind)]++;
      expected_total++;
    end
    check(int'(evq_count) == EventDepth, $sformatf(
          "evq_count_o %0d, expected %0d", evq_count, EventDepth));
    check(!evq_overflow, "head is a stored record");
    pop_pct = 100;
    while (evq_valid && !evq_overflow) tick();
    check(evq_overflow && evq_head.kind == HF_EV_OVERFLOW && evq_count == 1,
          "overflow record last");
    for (int g = 0; g < Groups; g++) begin
      int expected;
      expected = (expected_group[g] > 15) ? 15 : expected_group[g];
      check(int'(evq_head.info[4*g+:4]) == expected, $sformatf(
            "overflow group %0d counts %0d, expected %0d", g, evq_head.info[4*g+:4], expected));
    end
    check(int'(evq_head.hosts) == expected_total, $sformatf(
          "overflow total %0d, expected %0d", evq_head.hosts, expected_total));
    $display("errmgr: [%s] overflow record info %08h total %0d", test_name, evq_head.info,
             evq_head.hosts);
    drain_and_account();

    // Normal records resume after the drain
    send_wr_err(0, 0);
    pop_pct = 0;
    ticks(10);
    check(evq_count == 1 && !evq_overflow && evq_head.kind == HF_EV_WR_ERR,
          "normal record after the drain");
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Every source pulses at once, input queues and the event queue overflow
  task automatic test_storm(int storm_cycles);
    int failures_at_start;
    int generated;
    int records_before;
    failures_at_start = failed_checks;
    records_before = overflow_records;
    begin_test($sformatf("storm%0d", storm_cycles));
    apply_reset();
    pop_pct = 0;
    msi_ready_pct = 60;
    ticks(400);
    for (int c = 0; c < storm_cycles; c++) begin
      for (int s = 0; s < Subch; s++) begin
        send_rec(s, random_rec(s, 5, 5, 0));
        send_wr_err(s, urand(0, Hosts - 1));
      end
      for (int h = 0; h < Hosts; h++) begin
        send_viol(h, 1'(urand(0, 1)), urand(0, Subch - 1), $urandom);
      end
      for (int e = 0; e < NumEvSrc; e++) send_unit_event(e, HF_EV_EXT_TIMEOUT);
      tick();
    end
    generated = model.events.size();
    settle(2000);
    check(evq_count == 7'(EventDepth), $sformatf("evq_count_o %0d after the storm", evq_count));
    drain_and_account();
    check(overflow_records > records_before, "an overflow record was seen");
    $display("errmgr: [%s] %0d events generated", test_name, generated);

    // Normal records resume after the drain
    pop_pct = 0;
    send_unit_event(0, HF_EV_EXT_DONE);
    ticks(10);
    check(evq_count == 1 && !evq_overflow && evq_head.kind == HF_EV_EXT_DONE,
          "normal record after the storm");
    drain_and_account();
    end_test(failures_at_start);
  endtask

  // Software reads the head and pops it eight cycles later while one device
  // reports a corrected line every fourth cycle, so the overflow record sits
  // at the head while further events are lost. The rate keeps each record's
  // total below its saturation.
  task automatic test_read_pop();
    int failures_at_start;
    int records_before;
    failures_at_start = failed_checks;
    records_before = overflow_records;
    begin_test("read_pop");
    apply_reset();
    pop_pct = 30;
    pop_delay = 8;
    msi_ready_pct = 50;
    ticks(400);
    for (int i = 0; i < 8000; i++) begin
      if (i % 4 == 0) send_corr(5, 1, 3, 8);
      if (chance(1)) send_wr_err(urand(0, Subch - 1), urand(0, Hosts - 1));
      tick();
    end
    drain_and_account();
    check(overflow_records - records_before >= 4, $sformatf(
          "%0d overflow records popped", overflow_records - records_before));
    $display("errmgr: [%s] %0d overflow records popped", test_name,
             overflow_records - records_before);
    check_counters();
    end_test(failures_at_start);
  endtask

  // Interrupt under backpressure, enable and data changes
  task automatic test_msi();
    int failures_at_start;
    int start_count;
    failures_at_start = failed_checks;
    begin_test("msi");
    apply_reset();
    ticks(400);
    start_count = msi_count;

    // Disabled: the request waits for the enable
    rt_cfg.msi_en = 1'b0;
    pop_pct = 0;
    send_wr_err(2, 3);
    ticks(30);
    check(!msi_valid, "no message while disabled");
    rt_cfg.msi_en = 1'b1;
    ticks(30);

    // Drained while disabled: nothing is left to signal
    rt_cfg.msi_en = 1'b0;
    pop_pct = 100;
    send_wr_err(2, 3);
    ticks(30);
    rt_cfg.msi_en = 1'b1;
    ticks(30);

    // Random traffic, pops and backpressure
    for (int i = 0; i < 20000; i++) begin
      msi_ready_pct = (i / 2000) % 2 == 0 ? 10 : 70;
      pop_pct = (i / 3000) % 2 == 0 ? 5 : 40;
      if (chance(8)) send_wr_err(urand(0, Subch - 1), urand(0, Hosts - 1));
      if (chance(2)) send_unit_event(urand(0, NumEvSrc - 1), HF_EV_EXT_DONE);
      if (chance(1)) rt_cfg.msi_data = $urandom;
      if (chance(1)) rt_cfg.msi_en = !rt_cfg.msi_en;
      tick();
    end
    rt_cfg.msi_en = 1'b1;
    drain_and_account();
    $display("errmgr: [%s] %0d messages sent", test_name, msi_count - start_count);
    check(msi_count - start_count > 100, "messages were sent");
    end_test(failures_at_start);
  endtask

  // Random records and events at a rate the unit keeps up with
  task automatic test_random(int seed, int cycles);
    int failures_at_start;
    int line_serial;
    failures_at_start = failed_checks;
    begin_test($sformatf("random seed %0d", seed));
    void'($urandom(seed));
    apply_reset();
    set_threshold(urand(24, 60));
    set_spare_en(1);
    pop_pct = 30;
    msi_ready_pct = 50;
    spare_ready_pct = 20;
    line_serial = 0;
    for (int i = 0; i < cycles; i++) begin
      // Change settings only while the unit is idle
      if (i % 5000 == 0) begin
        settle();
        set_spare_en(chance(70));
        pop_pct = chance(50) ? urand(1, 10) : urand(20, 90);
      end
      for (int s = 0; s < Subch; s++) begin
        if (chance(1)) begin
          hf_corr_rec_t value;
          value = random_rec(s, 6, 3, 15);
          if (value.uncorr || value.axi_err) begin
            value.line[HF_RANK_LINE_W-1:0] = HF_RANK_LINE_W'(line_serial);
            line_serial++;
          end
          send_rec(s, value);
        end
        if (chance(1)) send_wr_err(s, urand(0, Hosts - 1));
      end
      for (int h = 0; h < Hosts; h++) begin
        if (chance(1)) send_viol(h, 1'(urand(0, 1)), urand(0, Subch - 1), $urandom);
      end
      for (int e = 0; e < NumEvSrc; e++) begin
        if (chance(1)) send_unit_event(e, hf_event_e'(urand(7, 11)));
      end
      tick();
    end
    settle();
    spare_ready_pct = 100;
    drain_and_account();
    check(model.spares.size() == 0, $sformatf("%0d spare requests not seen", model.spares.size()));
    check_counters();
    check_poison(1);
    end_test(failures_at_start);
  endtask

  // Reset in the middle of traffic, then a record in the first cycle
  task automatic test_reset_mid();
    int failures_at_start;
    failures_at_start = failed_checks;
    begin_test("reset_mid");
    apply_reset();
    set_threshold(30);
    pop_pct = 20;
    msi_ready_pct = 30;
    for (int i = 0; i < 3000; i++) begin
      for (int s = 0; s < Subch; s++) if (chance(1)) send_rec(s, random_rec(s, 6, 3, 10));
      tick();
    end
    test_reset_access();
    test_name = "reset_mid";
    end_test(failures_at_start);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed_checks = 0;
    cycle = 0;
    msi_count = 0;
    spare_count = 0;
    overflow_records = 0;
    overflow_records_drained = 0;
    popped_total = 0;
    lost_total = 0;
    lost_total_saturated = 0;
    foreach (lost_group[g]) begin
      lost_group[g] = 0;
      lost_saturated[g] = 0;
    end
    model = new(PoisonDepth);
    rec = '0;
    wr_err_host = '0;
    viol = '0;
    ev = '0;
    stat_sel = '0;
    stat_idx = '0;

    // Give the asynchronous reset an edge before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    set_defaults();
    clear_inputs();
    evq_pop = 1'b0;
    msi_ready = 1'b0;
    spare_ready = 1'b0;
    $display("errmgr: seed %0d", seed);

    test_reset_access();
    test_counts();
    test_marking();
    test_demand();
    test_leak();
    test_poison();
    test_overflow();
    test_storm(4);
    test_storm(40);
    test_read_pop();
    test_msi();
    test_random(seed * 101 + 1, 30000);
    test_random(seed * 101 + 2, 30000);
    test_reset_mid();

    $display("errmgr: %0d events popped, %0d overflow records, %0d messages, %0d spare requests",
             popped_total, overflow_records, msi_count, spare_count);
    $display("test-errmgr: %0d passed, %0d failed", passed, failed_checks);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(400_000_000);
    $display("errmgr: FAIL watchdog expired");
    $display("test-errmgr: %0d passed, %0d failed", passed, failed_checks + 1);
    $fatal(1, "errmgr: watchdog");
  end

endmodule
