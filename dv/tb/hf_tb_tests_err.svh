// Error manager tests

  // Reference model of the error manager
  import "DPI-C" function void hf_err_set_threshold(input int value);
  import "DPI-C" function int hf_err_threshold();
  import "DPI-C" function int hf_err_dev_corr(input int dev);
  import "DPI-C" function int hf_err_dev_uncorr(input int dev);
  import "DPI-C" function int hf_err_rank_state(
    input int subch,
    input int rank
  );
  import "DPI-C" function int hf_err_rank_sparing(
    input int subch,
    input int rank
  );
  import "DPI-C" function int hf_err_lines(
    input int subch,
    input int uncorr
  );
  import "DPI-C" function int hf_err_poison_count();
  import "DPI-C" function int hf_err_poison_line(input int i);
  import "DPI-C" function int hf_err_poison_info(input int i);
  import "DPI-C" function int hf_err_event_count();
  import "DPI-C" function int hf_err_event(
    input int i,
    output int head0
  );
  import "DPI-C" function int hf_err_event_state(input int i);
  import "DPI-C" function void hf_model_set_spare(
    input int enable,
    input int limit
  );
  import "DPI-C" function int hf_model_follow_settle();
  import "DPI-C" function int hf_model_follow_errors();
  import "DPI-C" function int hf_model_follow_stat(
    input int subch,
    input int which
  );

  // Registers
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegCommit = 16'h0008;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegThreshold = 16'h0020;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegLeak = 16'h0024;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegMsiCtrl = 16'h0038;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegMsiData = 16'h003C;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegEvqStatus = 16'h0060;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegEvqHead0 = 16'h0064;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegEvqHead1 = 16'h0068;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegEvqPop = 16'h006C;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegPoisonStatus = 16'h0070;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegCorrLines = 16'h0080;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegUncorrLines = 16'h00A0;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegRankState = 16'h0400;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegDevCorr = 16'h2000;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegDevUncorr = 16'h2004;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegPoisonLine = 16'h3000;
  localparam logic [HF_APB_ADDR_W-1:0] ErrRegPoisonInfo = 16'h3004;

  localparam int EvqStored = 63;
  localparam int ThresholdOff = 65535;
  localparam int NoDevice = 15;
  // Time for the demand scrub a read starts to report, and for the demand queues to empty
  // after a burst
  localparam longint SettleCycles = 400;
  localparam longint BurstSettleCycles = 4000;
  localparam int KindOverflow = 15;

  // Background traffic the model followed, as hf_model_follow_stat counts it
  localparam int FollowDemandRecords = 0;
  localparam int FollowDemandScrubs = 1;
  localparam int FollowScrubReads = 3;
  localparam int FollowScrubWrites = 4;
  localparam int FollowStray = 5;
  localparam int FollowHostReads = 8;
  localparam int FollowDue = 9;

  // Model events already compared with the queue, and the optional ones the last in-order
  // comparison found
  int ev_base = 0;
  int ev_optional_seen = 0;

  // APB completions seen by these tests
  longint err_apb_done = 0;
  logic [HF_APB_DATA_W-1:0] err_apb_rdata;
  logic err_apb_slverr;

  // MSI valid in the cycle after each pop, when the pop's request is judged
  bit pop_judge = 1'b0;
  bit pop_msi_valid = 1'b0;
  longint pops_judged = 0;

  always @(posedge clk) begin
    if (pop_judge) begin
      pop_msi_valid = msi_valid;
      pop_judge = 1'b0;
      pops_judged++;
    end
    if (rst_ni && apb_psel && apb_penable && apb_pready) begin
      err_apb_done++;
      err_apb_rdata  = apb_prdata;
      err_apb_slverr = apb_pslverr;
      if (apb_pwrite && apb_paddr == ErrRegEvqPop) pop_judge = 1'b1;
    end
  end

  // Drive msi_ready_i low for long stretches and at random
  bit msi_random = 1'b0;
  bit msi_level = 1'b1;
  int msi_stretch = 0;

  always @(posedge clk) begin
    if (msi_random) begin
      if (msi_stretch == 0) begin
        case (rng_below(rng, 3))
          0: begin
            msi_level   = 1'b0;
            msi_stretch = 1 + rng_below(rng, 300);
          end
          1: begin
            msi_level   = 1'b1;
            msi_stretch = 1 + rng_below(rng, 20);
          end
          default: begin
            msi_level   = 1'b0;
            msi_stretch = -(1 + rng_below(rng, 100));
          end
        endcase
      end
      if (msi_stretch > 0) begin
        msi_stretch--;
        msi_ready <= msi_level;
      end else begin
        msi_stretch++;
        msi_ready <= rng_below(rng, 2) == 1;
      end
    end
  end

  // MSI monitor
  longint msi_raised = 0;
  longint msi_sent = 0;
  bit msi_waiting = 1'b0;
  bit msi_check_data = 1'b0;
  logic [HF_MSI_DATA_W-1:0] msi_active = '0;
  logic [HF_MSI_DATA_W-1:0] msi_held = '0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      msi_waiting = 1'b0;
    end else if (msi_valid) begin
      if (msi_waiting && msi_data != msi_held) begin
        tb_error($sformatf("msi: data changed from 0x%08x to 0x%08x while waiting", msi_held,
                           msi_data));
      end
      if (!msi_waiting) begin
        msi_raised++;
        msi_held = msi_data;
        if (msi_check_data && msi_data != msi_active) begin
          tb_error($sformatf("msi: data 0x%08x, MSI_DATA is 0x%08x", msi_data, msi_active));
        end
      end
      msi_waiting = !msi_ready;
      if (msi_ready) msi_sent++;
    end else if (msi_waiting) begin
      tb_error("msi: valid dropped before ready");
      msi_waiting = 1'b0;
    end
  end

  // Register access

  task automatic reg_access(bit write, logic [HF_APB_ADDR_W-1:0] addr,
                            logic [HF_APB_DATA_W-1:0] data, output logic [HF_APB_DATA_W-1:0] rdata);
    apb_op_t op;
    longint target;
    while (apb_q.size() > 0 || apb_psel) run_cycles(1);
    target = err_apb_done + 1;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.check = ApbRandom;
    op.has_expect = 1'b0;
    op.expect_value = '0;
    op.expect_mask = '0;
    apb_q.push_back(op);
    while (err_apb_done < target) run_cycles(1);
    rdata = err_apb_rdata;
    if (err_apb_slverr) begin
      tb_error($sformatf("apb %s 0x%04x answered with PSLVERR", write ? "write" : "read", addr));
    end
  endtask

  task automatic reg_write(logic [HF_APB_ADDR_W-1:0] addr, logic [HF_APB_DATA_W-1:0] data);
    logic [HF_APB_DATA_W-1:0] unused;
    reg_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(logic [HF_APB_ADDR_W-1:0] addr, output logic [HF_APB_DATA_W-1:0] data);
    reg_access(1'b0, addr, '0, data);
  endtask

  task automatic reg_check(logic [HF_APB_ADDR_W-1:0] addr, logic [HF_APB_DATA_W-1:0] expected,
                           string what);
    logic [HF_APB_DATA_W-1:0] value;
    reg_read(addr, value);
    if (value != expected) begin
      tb_error($sformatf("%s (0x%04x): read 0x%08x, model 0x%08x", what, addr, value, expected));
    end else begin
      tb_pass();
    end
  endtask

  // Program the threshold, turn the leak and sparing off and tell the model. Sparing would
  // re-encode a marked rank for the rest of the test and change what its reads report.
  task automatic err_setup(int threshold);
    reg_write(ErrRegThreshold, 32'(threshold));
    reg_write(ErrRegLeak, 32'h0);
    if (Cfg.SparingEn) reg_write(HF_APB_ADDR_W'(reg_offset("SPARE_CTRL")), 32'h0);
    reg_write(ErrRegCommit, 32'h1);
    hf_err_set_threshold(threshold);
    hf_model_set_spare(0, int'(HF_RANK_LINE_W'('1)));
    $display("[%0d] %s: bucket threshold %0d, leak off", cycle, test_name, threshold);
  endtask

  // XOR pattern with exactly count nonzero bytes
  function automatic longint symbol_pattern(int count);
    logic [63:0] pattern = '0;
    int placed = 0;
    int at;
    while (placed < count) begin
      at = rng_below(rng, 8);
      if (pattern[8*at+:8] == 8'h00) begin
        pattern[8*at+:8] = 8'(1 + rng_below(rng, 255));
        placed++;
      end
    end
    return longint'(pattern);
  endfunction

  // Line of host on one subchannel; host h reaches rank h / 2 only
  function automatic logic [HF_HOST_LINE_W-1:0] rank_line(int host, int subch);
    logic [HF_HOST_LINE_W-1:0] addr;
    addr = any_line(subch);
    if (sub_line(host, addr) >> 30 != longint'(host / 2)) tb_error("rank_line: wrong rank");
    return addr;
  endfunction

  // Whether one more line with this many symbols corrected on the device marks it. The demand
  // scrub of a read that marks a device races the marking, and the model cannot tell in which
  // layout that scrub reads its line, so the tests send such an access as a partial write,
  // whose merge read starts no demand scrub.
  function automatic bit marks_device(int subch, int rank, int device, int symbols);
    return hf_err_rank_state(subch, rank) == 0 &&
        (hf_err_dev_uncorr(40 * subch + 10 * rank + device) >> 16) + symbols > hf_err_threshold();
  endfunction

  // Run one request alone so that its record reaches the error manager before the next
  task automatic serial(int host, hf_opcode_e opcode, logic [HF_HOST_LINE_W-1:0] addr,
                        logic [HF_MASK_W-1:0] mask = '1);
    push(host, opcode, addr, mask);
    wait_host_idle(host);
    run_cycles(SettleCycles);
  endtask

  function automatic int event_group(int kind);
    case (kind)
      0, 1, 2, 3, 4: return kind;
      5, 6, 12: return 5;
      7, 8: return 6;
      default: return 7;
    endcase
  endfunction

  // Pop every queued record
  task automatic drain_events(output logic [31:0] head1_q[$], output logic [31:0] head0_q[$]);
    logic [HF_APB_DATA_W-1:0] status;
    logic [HF_APB_DATA_W-1:0] head0;
    logic [HF_APB_DATA_W-1:0] head1;
    int count;
    head1_q.delete();
    head0_q.delete();
    reg_read(ErrRegEvqStatus, status);
    count = int'(status[6:0]);
    for (int i = 0; i < count; i++) begin
      reg_read(ErrRegEvqStatus, status);
      reg_read(ErrRegEvqHead1, head1);
      reg_read(ErrRegEvqHead0, head0);
      if (!head1[31]) tb_error($sformatf("evq: record %0d of %0d not valid", i, count));
      if (status[8] != (head1[3:0] == 4'(KindOverflow))) begin
        tb_error($sformatf("evq: status 0x%08x with head kind %0d", status, head1[3:0]));
      end
      if (int'(status[6:0]) != count - i) begin
        tb_error($sformatf("evq: status counts %0d records, %0d expected", status[6:0], count - i));
      end
      head1_q.push_back(head1);
      head0_q.push_back(head0);
      reg_write(ErrRegEvqPop, 32'h1);
    end
    reg_check(ErrRegEvqStatus, 32'h0, "evq: status after draining");
    $display("[%0d] %s: drained %0d event records", cycle, test_name, count);
  endtask

  function automatic string event_text(logic [31:0] head1, logic [31:0] head0);
    return $sformatf("kind %0d subch %0d rank %0d dev %0d hosts 0x%02x info 0x%08x", head1[3:0],
                     head1[6:4], head1[9:8], head1[15:12], head1[23:16], head0);
  endfunction

  // Drain the queue and compare it, in order, with the model's new events. A withdrawn event
  // is left out, and an optional one is passed over when the record does not match it.
  task automatic check_events_in_order();
    logic [31:0] head1_q[$];
    logic [31:0] head0_q[$];
    logic [31:0] want1[$];
    int want0[$];
    int state[$];
    int value;
    int next = 0;
    int required = 0;
    for (int i = ev_base; i < hf_err_event_count(); i++) begin
      if (hf_err_event_state(i) == EvWithdrawn) continue;
      want1.push_back(32'(hf_err_event(i, value)));
      want0.push_back(value);
      state.push_back(hf_err_event_state(i));
      if (hf_err_event_state(i) == EvRequired) required++;
    end
    ev_optional_seen = 0;
    drain_events(head1_q, head0_q);
    foreach (head1_q[i]) begin
      while (next < want1.size() && state[next] == EvOptional &&
             (head1_q[i] != want1[next] || head0_q[i] != 32'(want0[next]))) begin
        next++;
      end
      if (next >= want1.size()) begin
        tb_error($sformatf("evq: record %0d (%s) is beyond the model's events", i,
                           event_text(head1_q[i], head0_q[i])));
      end else if (head1_q[i] != want1[next] || head0_q[i] != 32'(want0[next])) begin
        tb_error($sformatf("evq: record %0d is %s, model %s", i, event_text(head1_q[i], head0_q[i]),
                           event_text(want1[next], 32'(want0[next]))));
        next++;
      end else begin
        if (state[next] == EvOptional) ev_optional_seen++;
        next++;
        tb_pass();
      end
    end
    for (int k = next; k < want1.size(); k++) begin
      if (state[k] == EvRequired) begin
        tb_error($sformatf("evq: model event %s missing", event_text(want1[k], 32'(want0[k]))));
      end
    end
    if (want1.size() != required || hf_err_event_count() - ev_base != want1.size()) begin
      $display("[%0d] %s: %0d records for %0d required, %0d optional (%0d found) and %0d withdrawn model events",
               cycle, test_name, head1_q.size(), required, want1.size() - required,
               ev_optional_seen, hf_err_event_count() - ev_base - want1.size());
    end
    ev_base = hf_err_event_count();
  endtask

  // Whether an overflow record counts the lost events plus some of the optional ones
  function automatic bit overflow_within(logic [31:0] head1, logic [31:0] head0, int lost,
                                         int lost_group[8], int spare, int spare_group[8]);
    int low;
    int high;
    low  = (lost > 255) ? 255 : lost;
    high = (lost + spare > 255) ? 255 : lost + spare;
    if (int'(head1[23:16]) < low || int'(head1[23:16]) > high) return 1'b0;
    for (int g = 0; g < 8; g++) begin
      low  = (lost_group[g] > 15) ? 15 : lost_group[g];
      high = (lost_group[g] + spare_group[g] > 15) ? 15 : lost_group[g] + spare_group[g];
      if (int'(head0[4*g+:4]) < low || int'(head0[4*g+:4]) > high) return 1'b0;
    end
    return head1[15:4] == '0;
  endfunction

  // Drain the queue and match it against the model's new events in any order. Records not in
  // the queue must be counted in an overflow record, which comes last.
  task automatic check_events_any_order(output int stored, output int lost);
    logic [31:0] head1_q[$];
    logic [31:0] head0_q[$];
    logic [31:0] want1[$];
    int want0[$];
    bit used[$];
    int lost_group[8];
    int value;
    int found;
    int last;
    int optional_q[$];
    int spare_group[8];
    int spare = 0;
    int total = 0;
    drain_events(head1_q, head0_q);
    for (int i = ev_base; i < hf_err_event_count(); i++) begin
      if (hf_err_event_state(i) == EvWithdrawn) continue;
      want1.push_back(32'(hf_err_event(i, value)));
      want0.push_back(value);
      used.push_back(1'b0);
      optional_q.push_back(hf_err_event_state(i) == EvOptional);
      total++;
    end
    last = head1_q.size() - 1;
    stored = 0;
    foreach (head1_q[i]) begin
      if (head1_q[i][3:0] == 4'(KindOverflow)) begin
        if (i != last) tb_error($sformatf("evq: overflow record at %0d of %0d", i, last + 1));
        continue;
      end
      found = -1;
      foreach (want1[k]) begin
        if (!used[k] && want1[k] == head1_q[i] && 32'(want0[k]) == head0_q[i]) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        tb_error($sformatf("evq: record %0d (%s) matches no model event", i,
                           event_text(head1_q[i], head0_q[i])));
      end else begin
        used[found] = 1'b1;
        stored++;
        tb_pass();
      end
    end

    // Count what the queue did not keep. An optional event not found may have been lost or
    // never raised, so it widens the counts the overflow record may hold.
    lost = 0;
    for (int g = 0; g < 8; g++) begin
      lost_group[g]  = 0;
      spare_group[g] = 0;
    end
    foreach (want1[k]) begin
      if (!used[k] && optional_q[k]) begin
        spare++;
        spare_group[event_group(int'(want1[k][3:0]))]++;
      end else if (!used[k]) begin
        lost++;
        lost_group[event_group(int'(want1[k][3:0]))]++;
      end
    end
    $display("[%0d] %s: %0d model events, %0d stored, %0d lost, lost by group %0d %0d %0d %0d %0d %0d %0d %0d",
             cycle, test_name, total, stored, lost, lost_group[0], lost_group[1], lost_group[2],
             lost_group[3], lost_group[4], lost_group[5], lost_group[6], lost_group[7]);
    if (stored > EvqStored) tb_error($sformatf("evq: %0d stored records", stored));
    if (head1_q.size() > 0 && head1_q[last][3:0] == 4'(KindOverflow) && spare > 0) begin
      if (!overflow_within(head1_q[last], head0_q[last], lost, lost_group, spare, spare_group))
      begin
        tb_error($sformatf("evq: overflow record %s for %0d lost and %0d optional events",
                           event_text(head1_q[last], head0_q[last]), lost, spare));
      end else begin
        tb_pass();
      end
    end else if (lost == 0) begin
      if (head1_q.size() > 0 && head1_q[last][3:0] == 4'(KindOverflow)) begin
        tb_error("evq: overflow record with no lost event");
      end else begin
        tb_pass();
      end
    end else if (head1_q.size() == 0 || head1_q[last][3:0] != 4'(KindOverflow)) begin
      tb_error($sformatf("evq: %0d events lost and no overflow record", lost));
    end else begin
      logic [31:0] want_info = '0;
      logic [31:0] want_head1;
      for (int g = 0; g < 8; g++) want_info[4*g+:4] = 4'((lost_group[g] > 15) ? 15 : lost_group[g]);
      want_head1 = {1'b1, 7'b0, 8'((lost > 255) ? 255 : lost), 12'h0, 4'(KindOverflow)};
      if (head1_q[last] != want_head1 || head0_q[last] != want_info) begin
        tb_error($sformatf("evq: overflow record %s, expected %s", event_text(head1_q[last],
                           head0_q[last]), event_text(want_head1, want_info)));
      end else begin
        $display("[%0d] %s: overflow record %s matches", cycle, test_name, event_text(
                 head1_q[last], head0_q[last]));
        tb_pass();
      end
    end
    ev_base = hf_err_event_count();
  endtask

  // Compare the counts of every device and subchannel with the model. Records lost at a full
  // input queue lose their counts as well, so after such losses every device count and bucket
  // may only fall short of the model.
  task automatic check_counts(bit input_loss = 1'b0);
    logic [HF_APB_DATA_W-1:0] value;
    logic [HF_APB_DATA_W-1:0] want;
    int wrong = 0;
    int nonzero = 0;
    for (int d = 0; d < NumSubch * HF_RANKS * HF_DEVICES; d++) begin
      reg_read(ErrRegDevCorr + HF_APB_ADDR_W'(8 * d), value);
      want = 32'(hf_err_dev_corr(d));
      if (input_loss ? value > want : value != want) begin
        if (wrong++ < 8) begin
          tb_error($sformatf("DEV_CORR[%0d] 0x%08x, model 0x%08x", d, value, hf_err_dev_corr(d)));
        end
      end
      if (value != 0) nonzero++;
      reg_read(ErrRegDevUncorr + HF_APB_ADDR_W'(8 * d), value);
      want = 32'(hf_err_dev_uncorr(d));
      if (input_loss ? value[31:16] > want[31:16] || value[15:0] > want[15:0] : value != want) begin
        if (wrong++ < 8) begin
          tb_error($sformatf("DEV_UNCORR[%0d] 0x%08x, model 0x%08x", d, value, hf_err_dev_uncorr(d)));
        end
      end
    end
    if (wrong == 0) tb_pass();
    $display("[%0d] %s: device counts read, %0d devices with corrections, %0d differ from the model",
             cycle, test_name, nonzero, wrong);
    for (int s = 0; s < NumSubch; s++) begin
      reg_check(ErrRegCorrLines + HF_APB_ADDR_W'(4 * s), 32'(hf_err_lines(s, 0)),
                $sformatf("CORR_LINES[%0d]", s));
      reg_check(ErrRegUncorrLines + HF_APB_ADDR_W'(4 * s), 32'(hf_err_lines(s, 1)),
                $sformatf("UNCORR_LINES[%0d]", s));
    end
  endtask

  // Compare the scrubs the model followed on the ports with the scrubber's counters. Every
  // scrub read has a demand record due or is a patrol read, and the demand records that saw
  // no scrub were dropped or merged, so SCRUB_DROP may not exceed them. With drop_ok clear no
  // record may be dropped at all. Call only with the ports idle.
  task automatic check_scrub_follow(bit drop_ok);
    logic [HF_APB_DATA_W-1:0] done;
    logic [HF_APB_DATA_W-1:0] written;
    logic [HF_APB_DATA_W-1:0] dropped;
    int records;
    int scrubs;
    int due;

    // Close the background reads that wrote nothing
    follow_checked = 1'b1;
    if (hf_model_follow_settle() != 0) begin
      tb_error($sformatf("model: %0d writes or scrubs on the ports it cannot account for",
                         hf_model_follow_errors()));
    end else begin
      tb_pass();
    end

    for (int s = 0; s < NumSubch; s++) begin
      records = hf_model_follow_stat(s, FollowDemandRecords);
      scrubs = hf_model_follow_stat(s, FollowDemandScrubs);
      due = hf_model_follow_stat(s, FollowDue);
      if (hf_model_follow_stat(s, FollowHostReads) != 0) begin
        tb_error($sformatf("subch %0d: %0d host reads never seen on AR", s, hf_model_follow_stat(
                           s, FollowHostReads)));
      end
      if (hf_model_follow_stat(s, FollowStray) != 0) begin
        tb_error($sformatf("subch %0d: %0d scrub reads with no demand record due and off the patrol",
                           s, hf_model_follow_stat(s, FollowStray)));
      end
      if (!Cfg.ScrubEn) begin
        if (records != 0 || hf_model_follow_stat(s, FollowScrubReads) != 0) begin
          tb_error($sformatf("subch %0d: scrubs without a scrubber", s));
        end else begin
          tb_pass();
        end
        continue;
      end

      // Check the counters against the scrubs seen
      reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_DONE[%0d]", s))), done);
      reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_WRITTEN[%0d]", s))), written);
      reg_read(HF_APB_ADDR_W'(reg_offset($sformatf("SCRUB_DROP[%0d]", s))), dropped);
      $display("[%0d] %s: subch %0d demand records %0d, scrubbed %0d (SCRUB_DONE %0d, model %0d), written back %0d (model %0d), dropped %0d, %0d dropped or merged",
               cycle, test_name, s, records, scrubs, done, hf_model_follow_stat(
               s, FollowScrubReads), written, hf_model_follow_stat(s, FollowScrubWrites), dropped,
               due);
      if (done != 32'(hf_model_follow_stat(s, FollowScrubReads)) ||
          written != 32'(hf_model_follow_stat(s, FollowScrubWrites))) begin
        tb_error($sformatf("subch %0d: SCRUB_DONE %0d and SCRUB_WRITTEN %0d, model %0d and %0d", s,
                           done, written, hf_model_follow_stat(s, FollowScrubReads),
                           hf_model_follow_stat(s, FollowScrubWrites)));
      end else begin
        tb_pass();
      end
      if (int'(dropped) > due || (!drop_ok && dropped != 0)) begin
        tb_error($sformatf("subch %0d: SCRUB_DROP %0d with %0d demand records left unscrubbed", s,
                           dropped, due));
      end else begin
        tb_pass();
      end
    end
  endtask

  // Leave out the running and stopped bits and the window bits while the model cannot tell
  // whether the sparing run has ended
  task automatic check_rank(int subch, int rank);
    logic [HF_APB_DATA_W-1:0] value;
    logic [HF_APB_DATA_W-1:0] mask;
    logic [HF_APB_ADDR_W-1:0] addr;
    addr = ErrRegRankState + HF_APB_ADDR_W'(4 * (4 * subch + rank));
    mask = hf_err_rank_sparing(subch, rank) != 0 ? ~32'h00ff_0600 : '1;
    reg_read(addr, value);
    if ((value & mask) != (32'(hf_err_rank_state(subch, rank)) & mask)) begin
      tb_error($sformatf("RANK_STATE[%0d][%0d] (0x%04x): read 0x%08x, model 0x%08x under mask 0x%08x",
                         subch, rank, addr, value, hf_err_rank_state(subch, rank), mask));
    end else begin
      tb_pass();
    end
  endtask

  // Compare the poison list with the model, in order or as a set where records raced
  task automatic check_poison_list(bit any_order = 1'b0);
    logic [HF_APB_DATA_W-1:0] line;
    logic [HF_APB_DATA_W-1:0] info;
    bit used[256];
    int found;
    int count = hf_err_poison_count();
    reg_check(ErrRegPoisonStatus, {15'b0, count == 256, 7'b0, 9'(count)}, "POISON_STATUS");
    for (int i = 0; i < 256; i++) used[i] = 1'b0;
    for (int i = 0; i <= count && i < 256; i++) begin
      if (!any_order || i == count) begin
        reg_check(ErrRegPoisonLine + HF_APB_ADDR_W'(8 * i), 32'(hf_err_poison_line(i)),
                  $sformatf("POISON_LINE[%0d]", i));
        reg_check(ErrRegPoisonInfo + HF_APB_ADDR_W'(8 * i), 32'(hf_err_poison_info(i)),
                  $sformatf("POISON_INFO[%0d]", i));
        continue;
      end
      reg_read(ErrRegPoisonLine + HF_APB_ADDR_W'(8 * i), line);
      reg_read(ErrRegPoisonInfo + HF_APB_ADDR_W'(8 * i), info);
      found = -1;
      for (int k = 0; k < count; k++) begin
        if (!used[k] && line == 32'(hf_err_poison_line(k)) && info == 32'(hf_err_poison_info(k)))
        begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        tb_error($sformatf("POISON entry %0d: line 0x%08x info 0x%08x not in the model", i, line,
                           info));
      end else begin
        used[found] = 1'b1;
        tb_pass();
      end
    end
    $display("[%0d] %s: poison list of %0d entries checked", cycle, test_name, count);
  endtask

  // Background traffic from hosts 4 to 7, which reach ranks 2 and 3 only
  task automatic background_traffic(int percent);
    for (int h = 4; h < NumHosts; h++) begin
      random_traffic(h);
      issue_pct[h] = percent;
    end
  endtask

  task automatic stop_background();
    for (int h = 4; h < NumHosts; h++) gen_en[h] = 1'b0;
    wait_idle();
  endtask

  // A device of subchannel 5 rank 1 fails a symbol at a time under traffic
  task automatic test_dev_fail();
    int Subch = 5;
    int Rank = 1;
    int Host = 2;
    int Failing = 3;
    int Other = 6;
    int threshold = 40;
    int marked_step = 0;
    int stored;
    int lost;
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_APB_DATA_W-1:0] state;

    run_cycles(PartitionLoadCycles);
    err_setup(threshold);
    background_traffic(30);

    // Raise the fault rate of the device step by step
    for (int step = 1; step <= 8 && marked_step == 0; step++) begin
      hf_model_clear_faults();
      hf_model_set_fault(Subch, Rank, Failing, FaultXor, symbol_pattern(step));
      for (int i = 0; i < 3; i++) begin
        if (marks_device(Subch, Rank, Failing, step)) begin
          serial(Host, HF_OP_WR_PTL, rank_line(Host, Subch), rng_next(rng) | 64'h1);
        end else begin
          serial(Host, HF_OP_RD, rank_line(Host, Subch));
        end
      end
      serial(Host, HF_OP_WR_PTL, rank_line(Host, Subch), rng_next(rng) | 64'h1);
      $display("[%0d] dev_fail: %0d bad symbols per line, bucket %0d in the model", cycle, step,
               hf_err_dev_uncorr(40 * Subch + 10 * Rank + Failing) >> 16);
      check_rank(Subch, Rank);
      if (hf_err_rank_state(Subch, Rank) != 0) marked_step = step;
    end
    if (marked_step == 0) tb_error("dev_fail: the model never marked the device");
    reg_read(ErrRegRankState + HF_APB_ADDR_W'(4 * (4 * Subch + Rank)), state);
    $display("[%0d] dev_fail: device %0d marked at %0d symbols per line, RANK_STATE 0x%08x", cycle,
             Failing, marked_step, state);
    check_events_in_order();

    // Garble the failed device and add up to four symbol errors on another one
    for (int extra = 0; extra <= 5; extra++) begin
      hf_model_clear_faults();
      hf_model_set_fault(Subch, Rank, Failing, FaultXor, symbol_pattern(8));
      if (extra > 0) hf_model_set_fault(Subch, Rank, Other, FaultXor, symbol_pattern(extra));
      // Uncorrectable lines are read once each, so the poison list has no racing repeats. Each
      // read and partial write is left alone until the demand scrub it starts has ended,
      // because a second read record merges into a scrub still queued and another entry
      // between a read's record and its scrub's enters the line again.
      for (int i = 0; i < 6; i++) begin
        addr = rank_line(Host, Subch);
        serial(Host, HF_OP_RD, addr);
        if (extra < 5) begin
          push(Host, HF_OP_WR, addr);
          push(Host, HF_OP_RD, addr);
        end
        serial(Host, HF_OP_WR_PTL, rank_line(Host, Subch), rng_next(rng) | 64'h1);
      end
      wait_host_idle(Host);
      run_cycles(BurstSettleCycles);
      $display("[%0d] dev_fail: failed device garbled with %0d further symbol errors, model reads %0d corrected %0d uncorrectable %0d",
               cycle, extra, hf_model_stat(StatReads), hf_model_stat(StatCorrected), hf_model_stat(
               StatUncorr));
      check_events_any_order(stored, lost);
    end

    // The rank stays degraded without the sparing engine
    run_cycles(2000);
    reg_read(ErrRegRankState + HF_APB_ADDR_W'(4 * (4 * Subch + Rank)), state);
    if (state != 32'(hf_err_rank_state(Subch, Rank)) || state[8] || state[9]) begin
      tb_error($sformatf("dev_fail: RANK_STATE 0x%08x, expected degraded 0x%08x", state,
                         hf_err_rank_state(Subch, Rank)));
    end else begin
      $display("[%0d] dev_fail: rank still degraded, RANK_STATE 0x%08x", cycle, state);
      tb_pass();
    end
    hf_model_clear_faults();
    hf_model_set_fault(Subch, Rank, Failing, FaultXor, symbol_pattern(8));
    for (int i = 0; i < 8; i++) push(Host, HF_OP_RD, rank_line(Host, Subch));
    wait_host_idle(Host);
    stop_background();
    run_cycles(BurstSettleCycles);
    check_scrub_follow(1'b0);
    check_events_any_order(stored, lost);
    check_counts();
    check_poison_list(1'b1);
    for (int s = 0; s < NumSubch; s++) begin
      for (int r = 0; r < HF_RANKS; r++) check_rank(s, r);
    end
  endtask

  // A second device over the threshold in a rank with a failed device
  task automatic test_dev_refused();
    int Subch = 2;
    int Rank = 3;
    int Host = 6;
    int Failing = 9;
    int Second = 1;
    int threshold = 30;
    int reads = 0;

    run_cycles(PartitionLoadCycles);
    err_setup(threshold);
    hf_model_set_fault(Subch, Rank, Failing, FaultXor, symbol_pattern(8));
    while (hf_err_rank_state(Subch, Rank) == 0 && reads < 20) begin
      if (marks_device(Subch, Rank, Failing, 8)) begin
        serial(Host, HF_OP_WR_PTL, rank_line(Host, Subch), rng_next(rng) | 64'h1);
      end else begin
        serial(Host, HF_OP_RD, rank_line(Host, Subch));
      end
      reads++;
    end
    $display("[%0d] dev_refused: device %0d marked after %0d reads", cycle, Failing, reads);
    check_rank(Subch, Rank);

    // Two symbols a line on a second device raise its bucket past the threshold and beyond
    hf_model_set_fault(Subch, Rank, Second, FaultXor, symbol_pattern(2));
    for (int i = 0; i < 22; i++) serial(Host, HF_OP_RD, rank_line(Host, Subch));
    $display("[%0d] dev_refused: device %0d bucket %0d in the model", cycle, Second,
             hf_err_dev_uncorr(40 * Subch + 10 * Rank + Second) >> 16);
    check_rank(Subch, Rank);
    check_events_in_order();
    check_counts();
  endtask

  // Event queue overflow in an error storm, then recovery
  task automatic test_evq_overflow();
    int stored;
    int lost;
    int subch;
    logic [HF_HOST_LINE_W-1:0] addr;

    run_cycles(PartitionLoadCycles);
    err_setup(ThresholdOff);

    // Storm on one subchannel: correctable lines, read errors and write errors
    hf_model_set_fault(0, 0, 5, FaultXor, symbol_pattern(8));
    hf_model_set_fault(0, 1, 2, FaultXor, symbol_pattern(3));
    for (int i = 0; i < 90; i++) push(0, HF_OP_RD, rank_line(0, 0));
    for (int i = 0; i < 40; i++) push(2, HF_OP_RD, rank_line(2, 0));
    for (int i = 0; i < 10; i++) push(2, HF_OP_WR_PTL, rank_line(2, 0), rng_next(rng) | 64'h1);
    for (int i = 0; i < 12; i++) begin
      addr = rank_line(1, 0);
      hf_model_set_resp_err(0, sub_line(1, addr), 1, 0);
      push(1, HF_OP_RD, addr);
    end
    for (int i = 0; i < 5; i++) begin
      addr = rank_line(1, 0);
      hf_model_set_resp_err(0, sub_line(1, addr), 0, 1);
      push(1, HF_OP_WR, addr);
    end
    wait_idle();
    run_cycles(BurstSettleCycles);
    $display("[%0d] evq_overflow: one-subchannel storm gave %0d model events", cycle,
             hf_err_event_count() - ev_base);
    check_scrub_follow(1'b1);
    check_events_any_order(stored, lost);
    if (stored != EvqStored) tb_error($sformatf("evq: %0d records stored before the overflow", stored));
    check_counts();

    // The queue stores records again
    for (int i = 0; i < 5; i++) serial(0, HF_OP_RD, rank_line(0, 0));
    check_events_in_order();

    // Storm on every subchannel from four hosts
    background_traffic(20);
    for (int s = 1; s < NumSubch; s++) begin
      hf_model_set_fault(s, 0, s, FaultXor, symbol_pattern(1 + s));
      hf_model_set_fault(s, 1, 9 - s, FaultXor, symbol_pattern(8));
    end
    for (int i = 0; i < 320; i++) begin
      subch = i % NumSubch;
      push(i % 4, HF_OP_RD, any_line(subch));
    end
    for (int h = 0; h < 4; h++) wait_host_idle(h);
    stop_background();
    run_cycles(BurstSettleCycles);
    check_scrub_follow(1'b1);
    check_events_any_order(stored, lost);
    check_counts(1'b1);
    check_poison_list(1'b1);

    // And again after the second storm
    for (int i = 0; i < 3; i++) serial(2, HF_OP_RD, rank_line(2, 3));
    check_events_in_order();
  endtask

  // Wait for the request of an MSI step to be raised and handshaken
  task automatic msi_expect(longint raised, longint sent, string step);
    run_cycles(200);
    if (msi_raised != raised || msi_sent != sent) begin
      tb_error($sformatf("msi %s: %0d raised %0d sent, expected %0d and %0d", step, msi_raised,
                         msi_sent, raised, sent));
    end else begin
      $display("[%0d] msi %s: %0d raised, %0d sent", cycle, step, msi_raised, msi_sent);
      tb_pass();
    end
  endtask

  // Read a corrected line and return how many records it adds. The demand scrub of the line
  // reports the correction a second time.
  task automatic msi_event(output int added);
    int start = hf_err_event_count();
    serial(0, HF_OP_RD, rank_line(0, 3));
    added = hf_err_event_count() - start;
  endtask

  task automatic msi_pop();
    reg_write(ErrRegEvqPop, 32'h1);
  endtask

  // Commit MSI_DATA and remember it for the monitor
  task automatic msi_program(logic [31:0] data, bit enable);
    reg_write(ErrRegMsiData, data);
    reg_write(ErrRegMsiCtrl, {31'b0, enable});
    reg_write(ErrRegCommit, 32'h1);
    msi_active = data;
  endtask

  // MSI re-send rule under backpressure
  task automatic test_msi();
    longint raised;
    longint sent;
    int queued = 0;
    int added;
    int expect_more;
    longint judged;
    logic [31:0] first_data;

    run_cycles(PartitionLoadCycles);
    err_setup(ThresholdOff);
    hf_model_set_fault(3, 0, 4, FaultXor, symbol_pattern(2));
    msi_ready <= 1'b0;
    first_data = 32'(rng_next(rng));
    msi_program(first_data, 1'b1);
    msi_check_data = 1'b1;
    raised = msi_raised;
    sent = msi_sent;

    // One message for the first event, held through more events and a new MSI_DATA
    msi_event(added);
    queued = added;
    msi_event(added);
    queued += added;
    msi_event(added);
    queued += added;
    msi_expect(raised + 1, sent, "three events with ready low");
    msi_program(32'(rng_next(rng)), 1'b1);
    run_cycles(300);
    if (!msi_valid || msi_data != first_data) begin
      tb_error($sformatf("msi: valid %0d data 0x%08x after MSI_DATA changed, expected 0x%08x",
                         msi_valid, msi_data, first_data));
    end else begin
      tb_pass();
    end
    msi_ready <= 1'b1;
    msi_expect(raised + 1, sent + 1, "ready raised");

    // A pop that leaves records asks for another message
    msi_pop();
    queued--;
    msi_expect(raised + 2, sent + 2, "pop with records left");

    // Pops while a message waits are covered by it
    msi_ready <= 1'b0;
    msi_pop();
    queued--;
    run_cycles(100);
    msi_event(added);
    queued += added;
    msi_event(added);
    queued += added;
    msi_pop();
    queued--;
    msi_expect(raised + 3, sent + 2, "two pops while the message waits");
    msi_ready <= 1'b1;
    msi_expect(raised + 3, sent + 3, "ready raised again");

    // Draining the queue asks for nothing once it is empty
    while (queued > 1) begin
      msi_pop();
      queued--;
      run_cycles(100);
    end
    raised = msi_raised;
    sent = msi_sent;
    msi_pop();
    queued--;
    msi_expect(raised, sent, "last pop");
    reg_check(ErrRegEvqStatus, 32'h0, "evq: status after the last pop");

    // A request while MSI is off waits for the enable, and a drained queue cancels it
    msi_program(msi_active, 1'b0);
    msi_event(added);
    queued += added;
    msi_expect(raised, sent, "event while disabled");
    msi_program(32'(rng_next(rng)), 1'b1);
    msi_expect(raised + 1, sent + 1, "enabled with a record queued");
    msi_program(msi_active, 1'b0);
    while (queued > 0) begin
      msi_pop();
      queued--;
    end
    msi_event(added);
    queued += added;
    while (queued > 0) begin
      msi_pop();
      queued--;
    end
    msi_program(msi_active, 1'b1);
    msi_expect(raised + 1, sent + 1, "request cancelled by draining");

    // Random backpressure: every request is judged in the cycle after its pop
    msi_random = 1'b1;
    for (int round = 0; round < 60; round++) begin
      expect_more = 0;
      if (queued == 0 || (queued < 40 && rng_below(rng, 2) == 0)) begin
        // An event on an empty queue asks for a message once no message waits
        if (queued == 0) begin
          while (msi_valid) run_cycles(1);
          expect_more = 1;
        end
        raised = msi_raised;
        msi_event(added);
        queued += added;
      end else begin
        raised = msi_raised;
        judged = pops_judged + 1;
        msi_pop();
        queued--;
        while (pops_judged < judged) run_cycles(1);
        expect_more = (queued > 0 && !pop_msi_valid) ? 1 : 0;
      end
      run_cycles(60);
      if (msi_raised != raised + expect_more) begin
        tb_error($sformatf("msi round %0d: %0d messages raised, expected %0d (queue %0d)", round,
                           msi_raised - raised, expect_more, queued));
      end else begin
        tb_pass();
      end
    end
    msi_random = 1'b0;
    msi_ready <= 1'b1;
    while (queued > 0) begin
      msi_pop();
      queued--;
    end
    run_cycles(100);
    $display("[%0d] msi: %0d messages raised, %0d sent in total", cycle, msi_raised, msi_sent);
    if (msi_raised != msi_sent) tb_error("msi: a message is still waiting at the end");
    reg_check(ErrRegEvqStatus, 32'h0, "evq: status at the end");
  endtask

  // Read the counts after a known set of correctable, uncorrectable and failed accesses. Each
  // read that finds an error starts a demand scrub, which re-reads the error and must add
  // nothing to the counts, the buckets or the line counters.
  task automatic test_err_counts();
    int BucketSubch = 2;
    int BucketRank = 1;
    int BucketHost = 3;
    int BucketDevice = 5;
    int BucketSymbols = 2;
    int BucketReads = 6;
    int BucketThreshold = 16;
    int demand_scrubs = 0;
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_HOST_LINE_W-1:0] repeat_addr;

    run_cycles(PartitionLoadCycles);
    err_setup(ThresholdOff);
    background_traffic(20);

    // Two devices with corrections, the larger count names the event's device
    hf_model_set_fault(1, 0, 2, FaultXor, symbol_pattern(3));
    hf_model_set_fault(1, 0, 7, FaultXor, symbol_pattern(2));

    // A tie names the lower device
    hf_model_set_fault(6, 1, 4, FaultXor, symbol_pattern(2));
    hf_model_set_fault(6, 1, 0, FaultXor, symbol_pattern(2));

    // Two garbled devices cannot be corrected
    hf_model_set_fault(4, 0, 1, FaultXor, symbol_pattern(8));
    hf_model_set_fault(4, 0, 8, FaultXor, symbol_pattern(8));

    for (int i = 0; i < 8; i++) serial(0, HF_OP_RD, rank_line(0, 1));
    for (int i = 0; i < 3; i++) serial(0, HF_OP_WR_PTL, rank_line(0, 1), rng_next(rng) | 64'h1);
    for (int i = 0; i < 4; i++) serial(2, HF_OP_RD, rank_line(2, 6));
    for (int i = 0; i < 5; i++) serial(1, HF_OP_RD, rank_line(1, 4));
    serial(1, HF_OP_WR_PTL, rank_line(1, 4), 64'hff);

    // A repeated line is entered once in the poison list, and again after another entry
    repeat_addr = rank_line(1, 3);
    hf_model_set_resp_err(3, sub_line(1, repeat_addr), 1, 0);
    serial(1, HF_OP_RD, repeat_addr);
    serial(1, HF_OP_RD, repeat_addr);
    serial(1, HF_OP_RD, rank_line(1, 4));
    serial(1, HF_OP_RD, repeat_addr);

    // Write errors
    for (int i = 0; i < 3; i++) begin
      addr = rank_line(0, 2);
      hf_model_set_resp_err(2, sub_line(0, addr), 0, 1);
      serial(0, (i == 2) ? HF_OP_WR_PTL : HF_OP_WR, addr, 64'h0f0f);
    end
    // Foreign-extent accesses through a window of host 0 onto host 1's first extents
    reg_write(16'h1014, 32'd8);
    reg_write(16'h1018, {6'b0, 10'd128, 5'b0, 3'd0, 3'b0, 1'b1, 2'b0, 2'd3});
    reg_write(16'h1010, {1'b1, 13'b0, 18'd1024});
    reg_write(ErrRegCommit, 32'h1);
    hf_model_set_window(0, 1, 1, 1024, 8, 3, 1, 0, 128);
    for (int i = 0; i < 6; i++) begin
      addr = HF_HOST_LINE_W'(64'd1024 << HF_EXT_LINE_W) + host_addr(i, longint'(rng_below(rng, 1 << 22)));
      serial(0, hf_opcode_e'(i % 3), addr, 64'hff00);
    end

    // A bucket below the threshold stays there, where counting each demand scrub as well would
    // take it past the threshold and mark the device
    reg_write(ErrRegThreshold, 32'(BucketThreshold));
    reg_write(ErrRegCommit, 32'h1);
    hf_err_set_threshold(BucketThreshold);
    hf_model_set_fault(BucketSubch, BucketRank, BucketDevice, FaultXor, symbol_pattern(
                       BucketSymbols));
    for (int i = 0; i < BucketReads; i++) begin
      serial(BucketHost, HF_OP_RD, rank_line(BucketHost, BucketSubch));
    end
    $display("[%0d] counts: bucket of device %0d at %0d in the model, threshold %0d", cycle,
             BucketDevice, hf_err_dev_uncorr(40 * BucketSubch + 10 * BucketRank + BucketDevice) >>
             16, BucketThreshold);
    check_rank(BucketSubch, BucketRank);

    stop_background();
    run_cycles(SettleCycles);
    $display("[%0d] counts: model reads %0d corrected %0d uncorrectable %0d miscorrected %0d", cycle,
             hf_model_stat(StatReads), hf_model_stat(StatCorrected), hf_model_stat(StatUncorr),
             hf_model_stat(StatMiscorrect));

    // Every scrub the ports showed must be one the model expected, none dropped
    check_scrub_follow(1'b0);
    for (int s = 0; s < NumSubch; s++) demand_scrubs += hf_model_follow_stat(s, FollowDemandScrubs);
    $display("[%0d] counts: %0d demand scrubs seen on the ports", cycle, demand_scrubs);
    if (Cfg.ScrubEn && demand_scrubs == 0) tb_error("counts: no demand scrub ran");
    check_counts();
    check_poison_list();
    check_events_in_order();
  endtask

  // Partial writes onto lines that are already uncorrectable
  task automatic test_ptl_uncorr();
    logic [HF_HOST_LINE_W-1:0] lines[$];
    logic [HF_HOST_LINE_W-1:0] addr;
    int reads = 0;
    int stored;
    int lost;

    run_cycles(PartitionLoadCycles);
    err_setup(24);

    // Normal layout, two devices in error
    hf_model_set_fault(3, 0, 2, FaultXor, symbol_pattern(5));
    hf_model_set_fault(3, 0, 5, FaultXor, symbol_pattern(5));
    for (int i = 0; i < 4; i++) begin
      addr = rank_line(0, 3);
      lines.push_back(addr);
      serial(0, HF_OP_WR, addr);
      serial(0, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
      serial(0, HF_OP_RD, addr);
    end
    hf_model_clear_faults();
    foreach (lines[i]) serial(0, HF_OP_RD, lines[i]);
    $display("[%0d] ptl_uncorr: normal layout done, model uncorrectable %0d", cycle, hf_model_stat(
             StatUncorr));
    check_events_in_order();

    // Degraded layout: a failed device plus five further symbol errors
    hf_model_set_fault(7, 1, 4, FaultXor, symbol_pattern(8));
    while (hf_err_rank_state(7, 1) == 0 && reads < 10) begin
      if (marks_device(7, 1, 4, 8)) begin
        serial(2, HF_OP_WR_PTL, rank_line(2, 7), rng_next(rng) | 64'h1);
      end else begin
        serial(2, HF_OP_RD, rank_line(2, 7));
      end
      reads++;
    end
    check_rank(7, 1);
    hf_model_set_fault(7, 1, 0, FaultXor, symbol_pattern(5));
    lines.delete();
    for (int i = 0; i < 4; i++) begin
      addr = rank_line(2, 7);
      lines.push_back(addr);
      serial(2, HF_OP_WR, addr);
      serial(2, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
      serial(2, HF_OP_RD, addr);
    end

    // The extra errors go away but the failed device still returns garbage
    hf_model_clear_faults();
    hf_model_set_fault(7, 1, 4, FaultXor, symbol_pattern(8));
    foreach (lines[i]) serial(2, HF_OP_RD, lines[i]);

    // A line read with an AXI error
    addr = rank_line(4, 2);
    hf_model_set_resp_err(2, sub_line(4, addr), 1, 0);
    serial(4, HF_OP_WR_PTL, addr, 64'hf0);
    hf_model_set_resp_err(2, sub_line(4, addr), 0, 0);
    serial(4, HF_OP_RD, addr);
    serial(4, HF_OP_WR_PTL, addr, 64'hf);
    serial(4, HF_OP_RD, addr);
    $display("[%0d] ptl_uncorr: model reads %0d uncorrectable %0d poison %0d", cycle,
             hf_model_stat(StatReads), hf_model_stat(StatUncorr), hf_model_stat(StatPoison));
    check_events_in_order();
    check_counts();
    check_poison_list();
  endtask

  // Firewall violations that time out

  // Window 1 of the host points at the first extents of the next host
  task automatic fw_foreign_window(int host);
    logic [31:0] ctrl;
    int owner = (host + 1) % NumHosts;
    ctrl = (32'd3 << reg_const("HF_PMC_WIN_CTRL_WAYS_SHIFT")) |
        reg_const("HF_PMC_WIN_CTRL_GRAN_4K") |
        (32'(owner * HF_DEFAULT_SLOTS) << reg_const("HF_PMC_WIN_CTRL_LOCAL_SHIFT"));
    apb_push(1'b1, reg_offset($sformatf("WIN_BASE[%0d][1]", host)),
             reg_const("HF_PMC_WIN_BASE_VALID") | 32'(NumSubch * HF_DEFAULT_SLOTS));
    apb_push(1'b1, reg_offset($sformatf("WIN_SIZE[%0d][1]", host)), 32'(NumSubch));
    apb_push(1'b1, reg_offset($sformatf("WIN_CTRL[%0d][1]", host)), ctrl);
    apb_commit();
    apb_wait();
  endtask

  function automatic logic [HF_HOST_LINE_W-1:0] fw_foreign_addr();
    return (HF_HOST_LINE_W'(NumSubch * HF_DEFAULT_SLOTS) << HF_EXT_LINE_W) +
        HF_HOST_LINE_W'(rng_next(rng) & ((64'(NumSubch) << HF_EXT_LINE_W) - 1));
  endfunction

  // Commit timeout settings and move the limits the host links check responses against
  task automatic timeout_commit(int prescale, int ticks);
    longint tick = (prescale == 0) ? 1 : longint'(prescale);
    reg_write(HF_APB_ADDR_W'(reg_offset("TIMEOUT_PRESCALE")), 32'(prescale));
    reg_write(HF_APB_ADDR_W'(reg_offset("TIMEOUT_TICKS")), 32'(ticks));
    reg_write(ErrRegCommit, 32'h1);
    timeout_early = (longint'(ticks) - 1) * tick;
    timeout_late  = longint'(ticks) * tick + 2 * tick + 300;
    $display("[%0d] %s: timeout prescale %0d, ticks %0d", cycle, test_name, prescale, ticks);
  endtask

  // A violation that times out in the ingress queue, behind reads that one subchannel's AR
  // port holds, is never logged. Violations before and after the stall are.
  task automatic test_fw_timeout_early();
    int host = int'(rng_below(rng, NumHosts));
    int subch = int'(rng_below(rng, NumSubch));
    int reads = 0;
    longint start;
    run_cycles(PartitionLoadCycles);
    fw_foreign_window(host);
    $display("[%0d] fw_timeout_early: host %0d, stalled subchannel %0d", cycle, host, subch);

    // Logged with nothing in its way
    push(host, HF_OP_WR, fw_foreign_addr());
    wait_host_idle(host);

    // Fill the host's path to the stalled subchannel until a read stays in the ingress queue
    timeout_commit(1, 1);
    timeout_ok[host] = 1'b1;
    ar_ready_pct[subch] = 0;
    do begin
      push(host, HF_OP_RD, any_line(subch));
      reads++;
      start = cycle;
      while (dir_q[host].size() > 0 && cycle - start < 1000) run_cycles(1);
      run_cycles(40);
    end while (credits_total[host] >= sent_total[host] + IngressDepth && reads < 256);
    if (credits_total[host] >= sent_total[host] + IngressDepth) begin
      tb_error($sformatf("fw_timeout_early: %0d reads never blocked the ingress queue", reads));
    end else begin
      $display("[%0d] fw_timeout_early: ingress queue blocked after %0d reads", cycle, reads);
    end

    // Time out a violation behind the blocked read
    push(host, HF_OP_RD, fw_foreign_addr());
    wait_host_idle(host);
    if (fw_timeout_ingress[host] != 1) begin
      tb_error($sformatf("fw_timeout_early: %0d violations timed out in the ingress queue",
                         fw_timeout_ingress[host]));
    end else begin
      tb_pass();
    end
    run_cycles(300);

    // Release the stall and let the pipeline empty, so every request leaves the ingress queue
    timeout_commit(Cfg.TimeoutPrescale, Cfg.TimeoutTicks);
    ar_ready_pct[subch] = 100;
    timeout_ok[host] = 1'b0;
    start = cycle;
    while (credits_total[host] < sent_total[host] + IngressDepth && cycle - start < 5000) begin
      run_cycles(1);
    end
    if (credits_total[host] < sent_total[host] + IngressDepth) begin
      tb_error($sformatf("fw_timeout_early: %0d of %0d request credits back after the stall",
                         credits_total[host], sent_total[host] + IngressDepth));
    end else begin
      tb_pass();
    end
    run_cycles(200);

    // Logged again once the path is clear
    push(host, HF_OP_RD, fw_foreign_addr());
    wait_host_idle(host);
    run_cycles(SettleCycles);
    check_events_in_order();
  endtask

  // With response credits held, violations are sent one at a time, each 20 cycles after the
  // request credit of the one before came back. The port keeps the error responses of the
  // first ones, and since none can leave, the rest wait at the firewall and time out there or
  // behind it.
  task automatic test_fw_timeout_late();
    int violations = 8;
    int host = int'(rng_below(rng, NumHosts));
    int first;
    int state;
    longint start;
    run_cycles(PartitionLoadCycles);
    fw_foreign_window(host);
    $display("[%0d] fw_timeout_late: host %0d", cycle, host);
    push(host, HF_OP_RD, fw_foreign_addr());
    wait_host_idle(host);
    hold_rsp_credits(host);

    // The error responses wait for credits well past the timeout, which does not count the
    // wait for a credit
    timeout_commit(1, 64);
    timeout_late = DrainLimit;
    timeout_ok[host] = 1'b1;
    first = hf_err_event_count();
    for (int i = 0; i < violations; i++) begin
      push(host, hf_opcode_e'(i % 3), fw_foreign_addr(), 64'hff);
      while (dir_q[host].size() > 0) run_cycles(1);
      start = cycle;
      while (credits_total[host] < sent_total[host] + IngressDepth && cycle - start < 1000) begin
        run_cycles(1);
      end
      run_cycles(20);
    end
    run_cycles(1000);
    $display("[%0d] fw_timeout_late: host %0d returns its response credits", cycle, host);
    credit_hold[host] = 1'b0;
    credit_pct[host]  = 100;
    wait_host_idle(host);
    if (fw_timeout_left[host] == 0) begin
      tb_error("fw_timeout_late: no violation timed out after leaving the ingress queue");
    end else begin
      $display("[%0d] fw_timeout_late: %0d violations timed out after leaving the ingress queue, %0d in it",
               cycle, fw_timeout_left[host], fw_timeout_ingress[host]);
      tb_pass();
    end

    // The first violation that timed out met an empty path to the firewall. Its error response
    // found the port full, because the responses before it were taken at once and none left
    // since, so it waited at the firewall after the check until it timed out.
    for (int i = 0; i < violations; i++) begin
      state = hf_err_event_state(first + i);
      if (state == EvRequired) continue;
      if (state == EvOptional) begin
        $display("[%0d] fw_timeout_late: violation %0d of %0d timed out after its check", cycle,
                 i + 1, violations);
        hf_model_firewall_timeout(first + i, FwChecked);
      end
      break;
    end
    timeout_commit(Cfg.TimeoutPrescale, Cfg.TimeoutTicks);
    timeout_ok[host] = 1'b0;
    run_cycles(SettleCycles);
    check_events_in_order();
  endtask

  // Stop the host's response credits and wait until the port has spent the ones it holds
  task automatic hold_rsp_credits(int host);
    credit_hold[host] = 1'b1;
    run_cycles(2);
    while (rsp_given[host] > 0) begin
      for (int i = 0; i < rsp_given[host]; i++) push(host, HF_OP_RD, any_addr());
      wait_host_idle(host);
    end
  endtask

  // A full write held at the AW port times out, and its timeout response reaches the host only
  // after a later full write of the host to the same line was accepted. The timed-out write may
  // be stored, but never over the later one, so the line reads back as the later write.
  task automatic test_wr_timeout_order();
    int host = int'(rng_below(rng, NumHosts));
    int subch = int'(rng_below(rng, NumSubch));
    logic [HF_HOST_LINE_W-1:0] addr = any_line(subch);
    longint start;
    run_cycles(PartitionLoadCycles);
    $display("[%0d] wr_timeout_order: host %0d, line 0x%010x on subchannel %0d", cycle, host, addr,
             subch);
    push(host, HF_OP_WR, addr);
    wait_host_idle(host);
    hold_rsp_credits(host);

    // Time out the first write at the stalled AW port; its response waits for a credit
    aw_ready_pct[subch] = 0;
    timeout_ok[host] = 1'b1;
    push(host, HF_OP_WR, addr);
    while (dir_q[host].size() > 0) run_cycles(1);
    run_cycles(20);
    timeout_commit(1, 1);
    run_cycles(1000);

    // The second write goes in behind it under the long timeout. The first write's response,
    // still to come, belongs to the short setting.
    timeout_commit(Cfg.TimeoutPrescale, Cfg.TimeoutTicks);
    timeout_early = 0;
    push(host, HF_OP_WR, addr);
    while (dir_q[host].size() > 0) run_cycles(1);
    run_cycles(20);
    credit_hold[host] = 1'b0;
    credit_pct[host] = 100;
    start = cycle;
    while (timeout_count[host] == 0 && cycle - start < 2000) run_cycles(1);
    if (timeout_count[host] != 1 || outstanding[host] != 1) begin
      tb_error($sformatf("wr_timeout_order: %0d timeouts with %0d requests outstanding, 1 and 1 expected",
                         timeout_count[host], outstanding[host]));
    end else if (hf_model_versions(subch, sub_line(host, addr)) == 0) begin
      tb_error("wr_timeout_order: the model lost the line");
    end else begin
      $display("[%0d] wr_timeout_order: first write timed out behind the second, line still known",
               cycle);
      tb_pass();
    end

    // Release the port and read the line back
    timeout_early = (longint'(Cfg.TimeoutTicks) - 1) * Cfg.TimeoutPrescale;
    run_cycles(200);
    aw_ready_pct[subch] = 100;
    wait_host_idle(host);
    timeout_ok[host] = 1'b0;
    push(host, HF_OP_RD, addr);
    push(host, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
    push(host, HF_OP_RD, addr);
    wait_host_idle(host);
  endtask
