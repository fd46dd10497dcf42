// Host link model and scoreboard of one host port

module hf_tb_host
  import hf_pkg::*;
  import hf_tb_pkg::*;
#(
    parameter int unsigned Host = 0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  int unsigned  seed_i,
    output logic         req_valid_o,
    output hf_host_req_t req_o,
    input  logic         req_credit_i,
    input  logic         rsp_valid_i,
    input  hf_host_rsp_t rsp_i,
    output logic         rsp_credit_o,
    input  logic         fatal_i,
    input  logic         port_rst_i,
    input  logic         port_rst_done_i,
    input  logic [1:0]   commit_phase_i,
    output logic         port_rst_req_o
);

  localparam int NumTags = HF_TAGS;
  localparam longint ScanPeriod = 1024;
  localparam longint NoResponseLimit = TimeoutCycles + 2 * Cfg.TimeoutPrescale + 1000;

  // Outstanding request as the scoreboard keeps it
  typedef struct {
    logic [2:0]                opcode;
    logic [HF_HOST_LINE_W-1:0] addr;
    int                        subch;
    longint                    line;
    int                        flags;
    line_data_t                data;
    longint                    sent;
    longint                    seq;
    int                        undo;
    int                        firewall;
    longint                    index;
    bit                        alt_valid;
    int                        alt_subch;
    longint                    alt_line;
    int                        alt_flags;
    line_data_t                alt_data;
  } exp_t;

  logic [63:0] rng = 64'h1;
  bit busy[NumTags] = '{default: 1'b0};
  exp_t expect_q[NumTags];
  int free_tags[$];
  bit in_reset = 1'b0;
  longint since_reset = 0;
  bit rsp_credit_q = 1'b0;
  int last_tag = 0;
  bit rst_low_prev = 1'b1;
  bit done_armed = 1'b0;
  int seen_epoch = 0;
  longint last_old_sent = -1;
  longint first_new_sent = -1;
  bit discarding = 1'b0;
  bit early_rsp = 1'b0;
  bit edge_stage = 1'b0;
  int edge_wait = 0;
  bit base_valid = 1'b0;
  hf_host_req_t base_req = '0;
  bit falling_valid = 1'b0;
  hf_host_req_t falling_req = '0;
  bit rst_req_q = 1'b0;
  int rst_req_left = 0;
  int raise_next = 0;
  longint rise_cycle = 0;

  assign rsp_credit_o = rsp_credit_q;
  assign req_valid_o = base_valid || falling_valid;
  assign req_o = falling_valid ? falling_req : base_req;
  assign port_rst_req_o = rst_req_q;

  function automatic string host_name();
    return $sformatf("host %0d", Host);
  endfunction

  // Forget every outstanding request; any prefix of each line's writes may have landed
  function automatic void drop_outstanding();
    hf_model_host_lost(int'(Host));
    old_tags[Host].delete();
    for (int t = 0; t < NumTags; t++) begin
      if (busy[t]) begin
        old_tags[Host].push_back(t);
        open_count(Host, extent_of(expect_q[t].subch, expect_q[t].line), -1);
      end
      busy[t] = 1'b0;
    end
    free_tags.delete();
    for (int t = 0; t < NumTags; t++) free_tags.push_back(t);
    outstanding[Host] = 0;
  endfunction

  function automatic int take_tag();
    int tag;
    if (rng_below(rng, 2) == 0) tag = free_tags.pop_back();
    else tag = free_tags.pop_front();
    return tag;
  endfunction

  function automatic logic [HF_MASK_W-1:0] random_mask();
    logic [HF_MASK_W-1:0] mask;
    int unsigned first;
    int unsigned count;
    case (rng_below(
        rng, 4
    ))
      0: mask = HF_MASK_W'(1) << rng_below(rng, HF_MASK_W);
      1: mask = rng_next(rng);
      2: begin
        first = rng_below(rng, HF_MASK_W);
        count = 1 + rng_below(rng, HF_MASK_W - first);
        mask  = ((HF_MASK_W'(1) << count) - 1) << first;
        if (count == HF_MASK_W) mask = '1;
      end
      default: mask = ~(HF_MASK_W'(1) << rng_below(rng, HF_MASK_W));
    endcase
    if (mask == '0) mask = HF_MASK_W'(1);
    return mask;
  endfunction

  function automatic logic [HF_HOST_LINE_W-1:0] random_addr();
    logic [HF_HOST_LINE_W-1:0] addr;
    int unsigned subch;
    if (rng_below(rng, 100) < miss_pct[Host]) begin
      addr = HF_HOST_LINE_W'(rng_next(rng));
      if (addr[39:22] < 18'(NumSubch * HF_DEFAULT_SLOTS)) addr[39] = 1'b1;
      return addr;
    end
    if (hot_lines[Host].size() > 0 && rng_below(rng, 100) < hot_pct[Host]) begin
      return hot_lines[Host][rng_below(rng, hot_lines[Host].size())];
    end
    do subch = rng_below(rng, NumSubch); while (!subch_mask[Host][subch]);
    return host_addr(subch, longint'(rng_next(rng) & 64'h1fff_ffff));
  endfunction

  // Build the next request, or return 0 when there is none
  function automatic bit next_request(output hf_host_req_t req, output dir_req_t dir);
    bit have_credit = credits_held[Host] > 0;
    bit can_track = free_tags.size() > 0 && outstanding[Host] < max_outstanding[Host];
    int unsigned draw;
    dir = '{default: '0};
    req = '0;
    if (fatal_seen[Host]) return 1'b0;

    // Queued test requests go first. One sent at a falling edge holds back every other beat.
    if (dir_q[Host].size() > 0) begin
      dir = dir_q[Host][0];
      if (dir.edge_kind inside {EdgeRegSetup, EdgeRegAccess, EdgeRegFirst, EdgeRspReuse}) begin
        return 1'b0;
      end
      if (dir.wait_idle && outstanding[Host] > 0) return 1'b0;
      if (!dir.reserve && credits_held[Host] <= credit_reserve[Host]) have_credit = 1'b0;
      if (!have_credit && !dir.ignore_credit) return 1'b0;
      if (!dir.violation && !can_track) return 1'b0;

      // Take a fixed tag out of the free list, waiting while it is still in use
      if (dir.tag >= 0 && !dir.violation) begin
        int found[$];
        if (busy[dir.tag]) return 1'b0;
        found = free_tags.find_first_index(x) with (x == dir.tag);
        if (found.size() > 0) free_tags.delete(found[0]);
      end
      void'(dir_q[Host].pop_front());
      req.opcode = hf_opcode_e'(dir.opcode);
      req.addr   = dir.addr;
      req.mask   = dir.mask;
      req.poison = dir.poison;
      req.data   = dir.data;
      if (dir.tag >= 0) req.tag = HF_TAG_W'(dir.tag);
      else if (dir.tag == ReuseTag) req.tag = HF_TAG_W'(last_tag);
      else req.tag = HF_TAG_W'(take_tag());
      last_tag = int'(req.tag);
      return 1'b1;
    end

    // Random traffic
    if (!gen_en[Host] || !have_credit || !can_track) return 1'b0;
    if (rng_below(rng, 100) >= issue_pct[Host]) return 1'b0;
    draw = rng_below(rng, 100);
    if (draw < rd_pct[Host]) req.opcode = HF_OP_RD;
    else if (rng_below(rng, 100) < ptl_pct[Host]) req.opcode = HF_OP_WR_PTL;
    else req.opcode = HF_OP_WR;
    req.addr = random_addr();
    req.data = rng_line(rng);
    req.mask = (req.opcode == HF_OP_WR_PTL) ? random_mask() :
               (req.opcode == HF_OP_WR) ? '1 : HF_MASK_W'(rng_next(rng));
    req.poison = (req.opcode != HF_OP_RD) && (rng_below(rng, 100) < poison_pct[Host]);
    req.tag = HF_TAG_W'(take_tag());
    return 1'b1;
  endfunction

  // Ask the model for the outcome and keep it under the tag
  function automatic void record(hf_host_req_t req, longint sent);
    exp_t entry;
    int subch;
    longint line;
    bit [HF_DATA_W-1:0] data;
    entry.opcode = req.opcode;
    entry.addr = req.addr;
    entry.flags = hf_model_request(
        int'(Host),
        int'(req.opcode),
        longint'(req.addr),
        longint'(req.mask),
        int'(req.poison),
        req.data,
        subch,
        line,
        data
    );
    entry.subch = subch;
    entry.line = line;
    entry.data = data;
    entry.sent = sent;
    record_wire_cycle[Host] = sent + 1;
    entry.seq = hf_model_last_seq();
    entry.undo = hf_model_last_undo();
    entry.firewall = hf_model_last_firewall();
    entry.index = sent_total[Host]++;
    entry.alt_valid = 1'b0;
    open_count(Host, extent_of(subch, line), 1);
    expect_q[req.tag] = entry;
    busy[req.tag] = 1'b1;
    outstanding[Host]++;
  endfunction

  // Whether a read or partial write under this outcome issues its AR
  function automatic bit reaches_port(logic [2:0] opcode, int flags);
    int status = flags & ExpStatusMask;
    return status == int'(HF_ST_OK) || (opcode == HF_OP_WR_PTL && status == int'(HF_ST_MEM_ERR));
  endfunction

  // A commit has changed the map: each outstanding request may be decoded by either map
  function automatic void rebase();
    int subch;
    longint line;
    bit [HF_DATA_W-1:0] data;
    int flags;
    last_old_sent  = -1;
    first_new_sent = -1;

    // A write in flight may land on either line, so forget both before predicting reads
    for (int t = 0; t < NumTags; t++) begin
      if (!busy[t] || expect_q[t].opcode == HF_OP_RD) continue;
      flags = hf_model_peek(int'(Host), int'(expect_q[t].opcode), longint'(expect_q[t].addr), subch,
                            line, data);
      if ((expect_q[t].flags & ExpStatusMask) == int'(HF_ST_OK)) begin
        hf_model_line_lost(expect_q[t].subch, expect_q[t].line);
      end
      if ((flags & ExpStatusMask) == int'(HF_ST_OK)) hf_model_line_lost(subch, line);
    end

    // A read or merge read may show its AR on the line of either map
    for (int t = 0; t < NumTags; t++) begin
      if (!busy[t]) continue;
      flags = hf_model_peek(int'(Host), int'(expect_q[t].opcode), longint'(expect_q[t].addr), subch,
                            line, data);
      if (expect_q[t].opcode != HF_OP_WR) begin
        hf_model_read_moved(expect_q[t].seq, expect_q[t].subch, expect_q[t].line,
                            int'(reaches_port(expect_q[t].opcode, expect_q[t].flags)), subch,
                            line, int'(reaches_port(expect_q[t].opcode, flags)));
      end
      expect_q[t].alt_valid = 1'b1;
      expect_q[t].alt_subch = subch;
      expect_q[t].alt_line = line;
      expect_q[t].alt_flags = flags;
      expect_q[t].alt_data = data;
    end
  endfunction

  // Why a response differs from one expectation, or an empty string
  function automatic string mismatch(int flags, line_data_t data, hf_host_rsp_t rsp);
    int status;
    status = flags & ExpStatusMask;
    if (int'(rsp.status) != status)
      return $sformatf("status %0d, expected %0d", rsp.status, status);
    if (status != int'(HF_ST_OK)) begin
      if (rsp.poison || rsp.data != '0) return "error response with poison or nonzero data";
      return "";
    end
    if (rsp.kind == HF_RSP_CPL) return rsp.poison ? "completion with poison" : "";
    if ((flags & (ExpUnknown | ExpVersions)) != 0) return "";
    if ((flags & ExpPoison) != 0) begin
      return rsp.poison ? "" : $sformatf("expected poison, got data %0x", rsp.data[63:0]);
    end
    if (rsp.poison) return ((flags & ExpPoisonOk) != 0) ? "" : "unexpected poison";
    if (rsp.data != data) begin
      return $sformatf("data mismatch\n  got  %0x\n  want %0x", rsp.data, data);
    end
    return "";
  endfunction

  // Check a read of a line that holds several versions, once per read
  function automatic string versions_error(exp_t entry, hf_host_rsp_t rsp);
    case (hf_model_read_check(entry.seq, rsp.data, int'(rsp.poison)))
      1: return "";
      0: return $sformatf("poison %0d data %0x matches none of the line's versions", rsp.poison,
                          rsp.data[63:0]);
      default: return "the model lost the read's versions";
    endcase
  endfunction

  // Requests of one host are decoded in order, so no later request may use the old map
  function automatic void note_map(exp_t entry, bit old_ok, bit new_ok, string where);
    if (old_ok && new_ok) map_either++;
    else if (old_ok) map_old_only++;
    else if (new_ok) map_new_only++;
    if (old_ok && !new_ok && entry.sent > last_old_sent) last_old_sent = entry.sent;
    if (new_ok && !old_ok && (first_new_sent < 0 || entry.sent < first_new_sent)) begin
      first_new_sent = entry.sent;
    end
    if (last_old_sent >= 0 && first_new_sent >= 0 && last_old_sent > first_new_sent) begin
      tb_error($sformatf(
               "%s: request sent at %0d decoded by the old map after one sent at %0d by the new map",
               where,
               last_old_sent,
               first_new_sent
               ));
    end
  endfunction

  // Compare one response with the model
  function automatic void check_response(hf_host_rsp_t rsp);
    exp_t entry;
    int status;
    string where;
    string old_error;
    string new_error;
    longint age;
    int ext_index;
    bit raced;
    if (!busy[rsp.tag]) begin
      tb_error($sformatf("%s: response with tag %0d that is not outstanding", host_name(), rsp.tag
               ));
      return;
    end
    entry = expect_q[rsp.tag];
    open_count(Host, extent_of(entry.subch, entry.line), -1);
    busy[rsp.tag] = 1'b0;
    free_tags.push_back(int'(rsp.tag));
    outstanding[Host]--;
    rsp_count[Host]++;
    if (rsp.status == HF_ST_OK && entry.subch >= 0 && entry.subch < NumSubch) begin
      if (entry.opcode == HF_OP_RD) host_subch_rd_rsp[Host][entry.subch]++;
      else host_subch_wr_rsp[Host][entry.subch]++;
    end
    age = cycle - entry.sent;
    status = entry.flags & ExpStatusMask;
    where = $sformatf(
        "%s tag %0d op %0d addr 0x%010x (subch %0d line 0x%08x)",
        host_name(),
        rsp.tag,
        entry.opcode,
        entry.addr,
        entry.subch,
        entry.line
    );

    if (rsp.kind != ((entry.flags & ExpKind) != 0 ? HF_RSP_CPL : HF_RSP_DATA)) begin
      tb_error($sformatf("%s: kind %0d", where, rsp.kind));
      return;
    end

    // Timeouts are legal only where the test allows them
    if (rsp.status == HF_ST_TIMEOUT) begin
      timeout_count[Host]++;
      if (!timeout_ok[Host] || age < timeout_early) begin
        tb_error($sformatf("%s: timeout after %0d cycles", where, age));
      end else begin
        tb_pass();
      end

      // The request leaves the ingress queue with the credit it returns, so a violation whose
      // credit is still out has not reached the firewall
      if (entry.firewall >= 0) begin
        if (credits_total[Host] < longint'(IngressDepth) + entry.index + 1) begin
          fw_timeout_ingress[Host]++;
          hf_model_firewall_timeout(entry.firewall, FwInIngress);
          $display("[%0d] %s: violation timed out in the ingress queue", cycle, where);
        end else begin
          fw_timeout_left[Host]++;
          hf_model_firewall_timeout(entry.firewall, FwUnknown);
          $display("[%0d] %s: violation timed out after leaving the ingress queue", cycle, where);
        end
      end
      if (entry.opcode != HF_OP_RD && status == int'(HF_ST_OK)) begin
        // A timed-out write may never have been stored, so the host's reads of the line that
        // were predicted after it and are still out may find the line without it, unless a
        // full write of the host still out lies between them and decides the line
        for (int t = 0; t < NumTags; t++) begin
          bit decided = 1'b0;
          if (!busy[t] || expect_q[t].opcode != HF_OP_RD || expect_q[t].seq < entry.seq ||
              expect_q[t].subch != entry.subch || expect_q[t].line != entry.line) begin
            continue;
          end
          for (int f = 0; f < NumTags; f++) begin
            if (busy[f] && expect_q[f].opcode == HF_OP_WR && !expect_q[f].alt_valid &&
                (expect_q[f].flags & ExpStatusMask) == int'(HF_ST_OK) &&
                expect_q[f].subch == entry.subch && expect_q[f].line == entry.line &&
                expect_q[f].seq > entry.seq && expect_q[f].seq < expect_q[t].seq) begin
              decided = 1'b1;
            end
          end
          if (!decided) begin
            expect_q[t].flags = (expect_q[t].flags & ~ExpVersions) | ExpUnknown;
            if (expect_q[t].alt_valid) begin
              expect_q[t].alt_flags = (expect_q[t].alt_flags & ~ExpVersions) | ExpUnknown;
            end
          end
        end
        if (entry.alt_valid) hf_model_line_lost(entry.subch, entry.line);
        else hf_model_write_timeout(int'(Host), entry.subch, entry.line, entry.seq);
      end
      return;
    end
    if (age > timeout_late) begin
      tb_error($sformatf("%s: answered %0d cycles after it was sent, past its timeout", where, age
               ));
      return;
    end

    // A command on the extent after the request was sent may refuse it, and a refused write
    // is taken back in the model
    ext_index = extent_of(entry.subch, entry.line);
    raced = (entry.flags & ExpRace) != 0 ||
        (ext_cmd_cycle.exists(ext_index) && ext_cmd_cycle[ext_index] >= entry.sent);
    if (rsp.status == HF_ST_PERM_ERR && status == int'(HF_ST_OK) && raced) begin
      race_refused[Host]++;
      if (entry.opcode != HF_OP_RD) hf_model_undo(entry.undo);
      if (rsp.poison || rsp.data != '0) begin
        tb_error($sformatf("%s: refused response with poison or data", where));
      end else begin
        tb_pass();
      end
      return;
    end

    if (entry.opcode == HF_OP_RD && rsp.status == HF_ST_OK) begin
      rd_lat_sum[Host] += age;
      rd_lat_count[Host]++;
      last_latency[Host] = int'(age);
    end

    // Retire the pending write, then compare under each map the request may have used
    if (rsp.kind == HF_RSP_CPL && status == int'(HF_ST_OK)) begin
      hf_model_write_done(entry.subch, entry.line, entry.seq);
    end
    old_error = mismatch(entry.flags, entry.data, rsp);
    if (old_error == "" && (entry.flags & ExpVersions) != 0) old_error = versions_error(entry, rsp);
    if (!entry.alt_valid) begin
      if (old_error != "") tb_error($sformatf("%s: %s", where, old_error));
      else tb_pass();
      return;
    end
    new_error = mismatch(entry.alt_flags, entry.alt_data, rsp);
    note_map(entry, old_error == "", new_error == "", where);
    if (old_error != "" && new_error != "") begin
      tb_error($sformatf(
               "%s: %s under the old map, and under the new map (subch %0d line 0x%08x) %s",
               where,
               old_error,
               entry.alt_subch,
               entry.alt_line,
               new_error
               ));
    end else begin
      tb_pass();
    end
  endfunction

  // Report requests that never got a response
  function automatic void scan_ages();
    for (int t = 0; t < NumTags; t++) begin
      if (busy[t] && cycle - expect_q[t].sent > NoResponseLimit) begin
        tb_error($sformatf(
                 "%s tag %0d addr 0x%010x: no response after %0d cycles",
                 host_name(),
                 t,
                 expect_q[t].addr,
                 cycle - expect_q[t].sent
                 ));
        busy[t] = 1'b0;
        open_count(Host, extent_of(expect_q[t].subch, expect_q[t].line), -1);
        free_tags.push_back(t);
        outstanding[Host]--;
      end
    end
  endfunction

  // The port discards the beats of t - 1 and t, so take them back from the model. The newest
  // goes first, because only a line's newest pending write can be taken back exactly.
  function automatic void withdraw_recent();
    int tags[$];
    int newest;
    exp_t entry;
    for (int t = 0; t < NumTags; t++) begin
      if (busy[t] && expect_q[t].sent >= cycle - 2) tags.push_back(t);
    end
    while (tags.size() > 0) begin
      newest = 0;
      foreach (tags[i]) if (expect_q[tags[i]].seq > expect_q[tags[newest]].seq) newest = i;
      entry = expect_q[tags[newest]];
      if (entry.firewall >= 0) begin
        hf_model_firewall_timeout(entry.firewall, FwInIngress);
      end else if (!entry.alt_valid && ((entry.flags & ExpStatusMask) == int'(HF_ST_OK) ||
                                        (entry.flags & ExpStatusMask) == int'(HF_ST_MEM_ERR))) begin
        hf_model_withdraw(int'(entry.opcode), entry.subch, entry.line, entry.seq, entry.undo);
      end
      $display("[%0d] %s: beat of tag %0d op %0d sent in cycle %0d discarded by the port reset",
               cycle, host_name(), tags[newest], entry.opcode, entry.sent + 1);
      busy[tags[newest]] = 1'b0;
      open_count(Host, extent_of(entry.subch, entry.line), -1);
      outstanding[Host]--;
      discarded[Host]++;
      tags.delete(newest);
    end
  endfunction

  // Every outstanding request becomes old: none may be answered from now on
  function automatic void enter_port_reset();
    status_at_reset = 1'b0;
    prst_active[Host] = 1'b1;
    prst_ever[Host] = 1'b1;
    prst_req_cycle[Host] = cycle;
    prst_done_cycle[Host] = -1;
    prst_exit_cycle[Host] = -1;
    first_credit_cycle[Host] = -1;
    first_req_cycle[Host] = -1;
    if (!fatal_seen[Host]) withdraw_recent();
    discarding = 1'b0;
    prst_old[Host] = outstanding[Host];
    done_armed = !port_rst_done_i;
    $display("[%0d] host %0d port reset requested with %0d requests outstanding%0s", cycle, Host,
             outstanding[Host], fatal_seen[Host] ? " in the fatal state" : "");
    if (!fatal_seen[Host]) drop_outstanding();
    credits_held[Host] = 0;
    rsp_given[Host] = 0;
  endfunction

  // The first credit after the reset request must follow done and a low request
  function automatic void leave_port_reset();
    // Done may rise in the cycle of the first fresh credit, never after it
    if (prst_done_cycle[Host] < 0 && port_rst_done_i && done_armed) begin
      prst_done_cycle[Host] = cycle;
      hf_model_host_retired(int'(Host));
      $display("[%0d] host %0d port reset done with the first fresh credit, %0d cycles after the request",
               cycle, Host, cycle - prst_req_cycle[Host]);
    end
    if (prst_done_cycle[Host] < 0) begin
      tb_error($sformatf("host %0d: credit during port reset before done", Host));
    end
    if (!rst_low_prev) begin
      tb_error($sformatf("host %0d: credit while the port reset request is still high", Host));
    end
    if (fatal_i) tb_error($sformatf("host %0d: fatal still high after the port reset", Host));
    prst_active[Host] = 1'b0;
    prst_exit_cycle[Host] = cycle;
    prst_count[Host]++;
    fatal_seen[Host] = 1'b0;
    credits_held[Host] = 0;
    credits_total[Host] = 0;
    sent_total[Host] = 0;
    $display("[%0d] host %0d port reset over, first credit %0d cycles after the request", cycle,
             Host, cycle - prst_req_cycle[Host]);
  endfunction

  function automatic void take_response(longint wire_cycle);
    note_progress();
    rsp_wire_cycle[Host][int'(rsp_i.tag)] = wire_cycle;
    if (rsp_given[Host] == 0) tb_error($sformatf("host %0d: response without credit", Host));
    else rsp_given[Host]--;
    if (prst_active[Host] && wire_cycle > prst_req_cycle[Host]) begin
      tb_error($sformatf("host %0d: response with tag %0d during port reset", Host, rsp_i.tag));
    end else if (fatal_seen[Host]) begin
      tb_error($sformatf("host %0d: response after fatal", Host));
    end else begin
      check_response(rsp_i);
    end
  endfunction

  // Bookkeeping of a beat put on the port; beats after a request protocol error are discarded
  // by the port, so the model never sees them
  function automatic void note_sent(hf_host_req_t req, dir_req_t dir, longint stamp);
    status_at_reset = 1'b0;
    if (dir.violation) begin
      violation_cycle[Host] = stamp;
      discarding = 1'b1;
    end else if (discarding) begin
      discarded[Host]++;
      $display("[%0d] %s: beat of tag %0d op %0d in cycle %0d follows a protocol error", cycle,
               host_name(), req.tag, req.opcode, stamp + 1);
    end else begin
      record(req, stamp);
    end
    if (credits_held[Host] > 0) credits_held[Host]--;
    if (first_req_cycle[Host] < 0) first_req_cycle[Host] = stamp;
    if (dir.edge_kind != EdgeNone) begin
      edge_sent[Host]++;
      edge_wire_cycle[Host] = stamp + 1;
    end
  endfunction

  function automatic void raise_request(int hold);
    rst_req_q <= 1'b1;
    rst_req_left = (hold < 1) ? 1 : hold;
  endfunction

  // Beats timed by an event of the cycle they are sent in: a response of their tag, or the
  // setup phase, access phase or first request cycle of a register port reset
  always @(negedge clk_i) begin
    hf_host_req_t req;
    dir_req_t dir;
    bit fire;
    falling_valid <= 1'b0;
    fire = 1'b0;
    if (rst_ni && !in_reset && !prst_active[Host] && !fatal_seen[Host] && !base_valid &&
        dir_q[Host].size() > 0) begin
      dir = dir_q[Host][0];
      case (dir.edge_kind)
        EdgeRspReuse: fire = rsp_valid_i && int'(rsp_i.tag) == dir.tag && busy[dir.tag];
        EdgeRegSetup: fire = commit_phase_i[0];
        EdgeRegAccess: fire = commit_phase_i[1];
        EdgeRegFirst: fire = port_rst_i;
        default: fire = 1'b0;
      endcase
    end
    if (fire) begin
      void'(dir_q[Host].pop_front());
      if (dir.edge_kind == EdgeRspReuse) begin
        take_response(rise_cycle + 1);
        early_rsp = 1'b1;
      end
      if (credits_held[Host] == 0 && !dir.ignore_credit) begin
        tb_error($sformatf("%s: no request credit for the beat timed by a port event", host_name()));
      end else begin
        req = '0;
        req.opcode = hf_opcode_e'(dir.opcode);
        req.addr = dir.addr;
        req.mask = dir.mask;
        req.poison = dir.poison;
        req.data = dir.data;
        if (dir.tag >= 0) begin
          int found[$];
          found = free_tags.find_first_index(x) with (x == dir.tag);
          if (found.size() > 0) free_tags.delete(found[0]);
          req.tag = HF_TAG_W'(dir.tag);
        end else if (dir.tag == ReuseTag) begin
          req.tag = HF_TAG_W'(last_tag);
        end else begin
          req.tag = HF_TAG_W'(take_tag());
        end
        last_tag = int'(req.tag);
        if (busy[req.tag] && !dir.violation) begin
          tb_error($sformatf("%s: tag %0d still busy for the timed beat", host_name(), req.tag));
        end
        note_sent(req, dir, rise_cycle);
        falling_valid <= 1'b1;
        falling_req <= req;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    hf_host_req_t req;
    dir_req_t dir;
    bit send;
    bit pulse_credit;
    if (!rst_ni) begin
      // Check the port stays quiet, from the first clock edge in reset on
      if (in_reset && (req_credit_i || rsp_valid_i)) begin
        tb_error($sformatf("host %0d: credit or response in reset", Host));
      end

      // Drop all state on entry
      if (!in_reset) begin
        in_reset = 1'b1;
        rng = rng_seed(seed_i + 32'(reset_count) * 7919, Host);
        drop_outstanding();
        credits_held[Host] = 0;
        credits_total[Host] = 0;
        sent_total[Host] = 0;
        rsp_given[Host] = 0;
        fatal_seen[Host] = 1'b0;
        prst_active[Host] = 1'b0;
        prst_ever[Host] = 1'b0;
        first_credit_cycle[Host] = -1;
        first_req_cycle[Host] = -1;
        since_reset = 0;
        discarding = 1'b0;
        early_rsp = 1'b0;
        edge_stage = 1'b0;
        edge_wait = 0;
        rst_req_left = 0;
        raise_next = 0;
      end
      base_valid <= 1'b0;
      base_req <= '0;
      rsp_credit_q <= 1'b0;
      rst_req_q <= 1'b0;
    end else begin
      in_reset = 1'b0;
      since_reset++;
      rise_cycle = cycle;
      if (rst_req_left > 0) begin
        rst_req_left--;
        if (rst_req_left == 0) rst_req_q <= 1'b0;
      end

      // Follow a commit of the decoder map or the injection before anything is predicted. A
      // commit of other settings leaves every expectation as it is, to avoid losing the lines
      // of the writes in flight.
      sync_commit();
      if (commit_epoch != seen_epoch) begin
        seen_epoch = commit_epoch;
        if (commit_moves) rebase();
      end

      // Take request credits; the first one after a port reset ends it
      if (req_credit_i) begin
        note_progress();
        if (since_reset < PartitionLoadCycles) begin
          tb_error($sformatf(
                   "host %0d: credit %0d cycles after reset, before the partition load",
                   Host,
                   since_reset
                   ));
        end
        if (prst_active[Host] && cycle > prst_req_cycle[Host]) leave_port_reset();
        if (first_credit_cycle[Host] < 0) first_credit_cycle[Host] = cycle;
        else if (fatal_seen[Host]) tb_error($sformatf("host %0d: credit after fatal", Host));
        credits_held[Host]++;
        credits_total[Host]++;
        if (credits_held[Host] > IngressDepth) begin
          tb_error($sformatf("host %0d: %0d request credits held", Host, credits_held[Host]));
        end
      end

      // Check a response, unless the falling edge took it already
      if (rsp_valid_i && !early_rsp) take_response(cycle);
      early_rsp = 1'b0;

      // Note when the port reports its old work retired
      if (!port_rst_done_i) done_armed = 1'b1;
      if (port_rst_done_i) begin
        if (!prst_ever[Host]) begin
          tb_error($sformatf("host %0d: port reset done without a port reset", Host));
        end else if (prst_active[Host] && done_armed && prst_done_cycle[Host] < 0) begin
          prst_done_cycle[Host] = cycle;
          hf_model_host_retired(int'(Host));
          $display("[%0d] host %0d port reset done, %0d cycles after the request", cycle, Host,
                   cycle - prst_req_cycle[Host]);
        end
      end

      // Start a port reset
      if (port_rst_i && !prst_active[Host]) enter_port_reset();
      rst_low_prev = !port_rst_i;

      // Note the fatal state
      if (fatal_i && !fatal_seen[Host] && !prst_active[Host]) begin
        fatal_seen[Host]  = 1'b1;
        fatal_cycle[Host] = cycle;
        if (!expect_fatal[Host]) tb_error($sformatf("host %0d: unexpected fatal", Host));
        else $display("[%0d] host %0d fatal", cycle, Host);
        drop_outstanding();
      end else if (!fatal_i && fatal_seen[Host] && !prst_active[Host]) begin
        tb_error($sformatf("host %0d: fatal dropped without a port reset", Host));
        fatal_seen[Host] = 1'b0;
      end

      if (cycle % ScanPeriod == 0) scan_ages();

      // Raise the reset request a cycle after the beat, or give one response credit a cycle
      // ahead of the queued beat
      if (raise_next > 0) begin
        raise_request(raise_next);
        raise_next = 0;
      end
      pulse_credit = 1'b0;
      send = 1'b0;
      if (!prst_active[Host] && !fatal_seen[Host] && dir_q[Host].size() > 0 && !edge_stage &&
          dir_q[Host][0].edge_kind inside {EdgeRstBefore, EdgeCreditFirst}) begin
        edge_stage = 1'b1;
        if (dir_q[Host][0].edge_kind == EdgeRstBefore) begin
          raise_request(dir_q[Host][0].rst_hold);
        end else begin
          pulse_credit = 1'b1;
          pulse_wire_cycle[Host] = cycle + 1;
          edge_wait = dir_q[Host][0].rst_hold - 1;
        end
      end else if (edge_wait > 0) begin
        edge_wait--;
      end else begin
        send = !prst_active[Host] && next_request(req, dir);
      end

      // Drive the next request
      if (send) begin
        note_sent(req, dir, cycle);
        edge_stage = 1'b0;
        if (dir.edge_kind == EdgeRstSame) raise_request(dir.rst_hold);
        if (dir.edge_kind == EdgeRstAfter) raise_next = dir.rst_hold < 1 ? 1 : dir.rst_hold;
      end
      base_valid <= send;
      base_req <= send ? req : '0;

      // Return a response credit, none while the port is in reset
      if (prst_active[Host]) begin
        rsp_credit_q <= 1'b0;
      end else if (pulse_credit) begin
        rsp_given[Host]++;
        rsp_credit_q <= 1'b1;
      end else if (!credit_hold[Host] && rsp_given[Host] < RspCreditMax && rng_below(
              rng, 100
          ) < credit_pct[Host]) begin
        rsp_given[Host]++;
        rsp_credit_q <= 1'b1;
      end else if (credit_extra[Host] && rsp_given[Host] == RspCreditMax) begin
        credit_extra[Host] = 1'b0;
        violation_cycle[Host] = cycle;
        rsp_credit_q <= 1'b1;
      end else begin
        rsp_credit_q <= 1'b0;
      end
    end
  end

endmodule
