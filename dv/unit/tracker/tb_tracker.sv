// Tracker unit testbench

module tb_tracker;
  import hf_pkg::*;

`ifdef TB_SMALL
  localparam hf_cfg_t Cfg = '{
      NumHosts: 2,
      NumSubch: 2,
      IngressDepth: HF_CFG_DEFAULT.IngressDepth,
      RspCreditMax: HF_CFG_DEFAULT.RspCreditMax,
      ErrRspDepth: HF_CFG_DEFAULT.ErrRspDepth,
      TrkEntries: HF_CFG_DEFAULT.TrkEntries,
      TrkBanks: HF_CFG_DEFAULT.TrkBanks,
      TrkReserved: HF_CFG_DEFAULT.TrkReserved,
      TrkHostMax: HF_CFG_DEFAULT.TrkHostMax,
      HostQDepth: HF_CFG_DEFAULT.HostQDepth,
      RdCtx: HF_CFG_DEFAULT.RdCtx,
      WrCtx: HF_CFG_DEFAULT.WrCtx,
      RdCtxHostCap: HF_CFG_DEFAULT.RdCtxHostCap,
      WrCtxHostCap: HF_CFG_DEFAULT.WrCtxHostCap,
      RdCtxRsv: HF_CFG_DEFAULT.RdCtxRsv,
      WrCtxRsv: HF_CFG_DEFAULT.WrCtxRsv,
      PendingDepth: HF_CFG_DEFAULT.PendingDepth,
      CplDepth: HF_CFG_DEFAULT.CplDepth,
      TimeoutPrescale: HF_CFG_DEFAULT.TimeoutPrescale,
      TimeoutTicks: HF_CFG_DEFAULT.TimeoutTicks,
      EventDepth: 64,
      PoisonDepth: 256,
      SpareInFlight: 8,
      ScrubEn: HF_CFG_DEFAULT.ScrubEn,
      SparingEn: HF_CFG_DEFAULT.SparingEn,
      ExtentMgrEn: HF_CFG_DEFAULT.ExtentMgrEn,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam string Suffix = "_small";
`else
  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam string Suffix = "";
`endif

  localparam int H = Cfg.NumHosts;
  localparam int S = Cfg.NumSubch;
  localparam int E = Cfg.TrkEntries;
  localparam int B = Cfg.TrkBanks;
  localparam int D = Cfg.TrkEntries / Cfg.TrkBanks;
  localparam int R = Cfg.TrkReserved;
  localparam int M = Cfg.TrkHostMax;
  localparam int SharedTotal = E - H * R;
  localparam int WatchdogCycles = 400000;

  // DUT signals
  logic clk;
  logic rst_n;
  logic [H-1:0] offer_valid;
  logic [H-1:0][HF_ENTRY_W-1:0] offer_entry;
  logic [H-1:0] take;
  logic [H-1:0][HF_DATA_W-1:0] take_data;
  logic [H-1:0][HF_MASK_W-1:0] take_mask;
  logic [H-1:0] free_valid;
  logic [H-1:0][HF_ENTRY_W-1:0] free_entry;
  logic [S-1:0][1:0] rd_req;
  logic [S-1:0][1:0][HF_ENTRY_W-1:0] rd_entry;
  logic [S-1:0][1:0] rd_gnt;
  logic [S-1:0] rd_valid;
  logic [S-1:0] rd_src;
  logic [S-1:0][HF_DATA_W-1:0] rd_data;
  logic [S-1:0][HF_MASK_W-1:0] rd_mask;
  logic [S-1:0][1:0] done_valid;
  logic [S-1:0][1:0][HF_ENTRY_W-1:0] done_entry;
  logic snap_start;
  logic [H-1:0] snap_hosts;
  logic snap_empty;

  hf_tracker #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .offer_valid_o(offer_valid),
      .offer_entry_o(offer_entry),
      .take_i       (take),
      .take_data_i  (take_data),
      .take_mask_i  (take_mask),
      .free_valid_i (free_valid),
      .free_entry_i (free_entry),
      .rd_req_i     (rd_req),
      .rd_entry_i   (rd_entry),
      .rd_gnt_o     (rd_gnt),
      .rd_valid_o   (rd_valid),
      .rd_src_o     (rd_src),
      .rd_data_o    (rd_data),
      .rd_mask_o    (rd_mask),
      .done_valid_i (done_valid),
      .done_entry_i (done_entry),
      .snap_start_i (snap_start),
      .snap_hosts_i (snap_hosts),
      .snap_empty_o (snap_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Results
  string test_name;
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("ERROR cycle %0d: %s", cyc, what);
    end
  endfunction

  // Reference model of the pool
  bit busy[E];
  int owner[E];
  bit done[E];
  bit snap[E];
  int snap_count;
  int pending_reads[E];
  bit data_known[E];
  logic [HF_DATA_W-1:0] data_mem[E];
  logic [HF_MASK_W-1:0] mask_mem[E];
  int used[H];
  int owned[H][$];
  int bank_free[B];
  int cyc;

  // State one cycle back, for the offer bound
  int prev_used[H];
  int prev_bank_free[B];
  int offer_wait[H];
  int max_offer_wait;
  int peak_used[H];
  int entitled_closed;
  int peak_shared;

  // Stimulus knobs per host
  int take_pct[H];
  int free_pct[H];
  int host_target[H];
  int read_pct;
  int done_pct;
  int snap_pct;
  bit reset_read;
  bit tb_active;
  typedef enum int {
    ReadRandom,
    ReadOneBank,
    ReadOwnBank
  } read_mode_e;
  read_mode_e read_mode;
  int same_bank[$];
  int own_bank[B][$];

  // Read requests held by each subchannel source
  bit req_active[S][2];
  int req_entry_q[S][2];
  int req_wait[S];
  int max_req_wait;
  int fresh[$];

  typedef struct {
    int due;
    bit src;
    bit known;
    logic [HF_DATA_W-1:0] data;
    logic [HF_MASK_W-1:0] mask;
  } ret_t;
  ret_t expect_q[S][$];

  // Counters
  longint grants_total;
  longint req_cycles_total;
  int snap_starts;
  int snap_drains;
  int snap_races;
  bit model_snap_was_full;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic logic [HF_DATA_W-1:0] rand_data();
    logic [HF_DATA_W-1:0] value;
    for (int i = 0; i < HF_DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int shared_used();
    int sum = 0;
    for (int h = 0; h < H; h++) if (used[h] > R) sum += used[h] - R;
    return sum;
  endfunction

  function automatic void model_reset();
    for (int e = 0; e < E; e++) begin
      busy[e] = 0;
      done[e] = 0;
      snap[e] = 0;
      pending_reads[e] = 0;
      data_known[e] = 0;
    end
    snap_count = 0;
    for (int h = 0; h < H; h++) begin
      used[h] = 0;
      owned[h].delete();
      prev_used[h]  = 0;
      offer_wait[h] = 0;
    end
    for (int b = 0; b < B; b++) begin
      bank_free[b] = D;
      prev_bank_free[b] = 0;
    end
    for (int s = 0; s < S; s++) begin
      expect_q[s].delete();
      req_active[s][0] = 0;
      req_active[s][1] = 0;
      req_wait[s] = 0;
    end
    fresh.delete();
    cyc = 0;
  endfunction

  task automatic drive_idle();
    take       <= '0;
    take_data  <= '0;
    take_mask  <= '0;
    free_valid <= '0;
    free_entry <= '0;
    rd_req     <= '0;
    rd_entry   <= '0;
    done_valid <= '0;
    done_entry <= '0;
    snap_start <= 1'b0;
    snap_hosts <= '0;
  endtask

  // Check the registered outputs of this cycle
  function automatic void check_outputs();
    for (int h = 0; h < H; h++) begin
      int entry = int'(offer_entry[h]);
      int bank = entry / D;
      bit entitled = prev_used[h] < R && prev_bank_free[(h+cyc)%B] >= 2 && cyc >= 1;
      if (offer_valid[h]) begin
        check(entry < E, $sformatf("host %0d offered entry %0d out of range", h, entry));
        if (entry >= E) continue;
        check(!busy[entry], $sformatf("host %0d offered busy entry %0d", h, entry));
        check(bank == (h + cyc) % B, $sformatf(
              "host %0d offered bank %0d, rotation gives %0d", h, bank, (h + cyc) % B));
        check(used[h] < M, $sformatf("host %0d at %0d entries got an offer", h, used[h]));
        for (int g = 0; g < h; g++) begin
          check(!(offer_valid[g] && int'(offer_entry[g]) == entry), $sformatf(
                "entry %0d offered to hosts %0d and %0d", entry, g, h));
        end
      end
      if (entitled && shared_used() >= SharedTotal - 3 * H) entitled_closed++;
      if (entitled && !offer_valid[h]) begin
        offer_wait[h]++;
      end else begin
        offer_wait[h] = 0;
      end
      if (offer_wait[h] > max_offer_wait) max_offer_wait = offer_wait[h];
      check(offer_wait[h] < B, $sformatf(
            "host %0d at %0d entries waited %0d cycles for an offer", h, prev_used[h], offer_wait[h]
            ));
    end

    for (int s = 0; s < S; s++) begin
      bit due_now = expect_q[s].size() > 0 && expect_q[s][0].due == cyc;
      if (expect_q[s].size() > 0) begin
        check(expect_q[s][0].due >= cyc, $sformatf("subchannel %0d read return missing", s));
      end
      check(rd_valid[s] == due_now, $sformatf(
            "subchannel %0d rd_valid %0b, expected %0b", s, rd_valid[s], due_now));
      if (rd_valid[s] && due_now) begin
        ret_t ret = expect_q[s].pop_front();
        check(rd_src[s] == ret.src, $sformatf(
              "subchannel %0d source %0b, expected %0b", s, rd_src[s], ret.src));
        if (ret.known) begin
          check(rd_data[s] == ret.data, $sformatf("subchannel %0d data mismatch", s));
          check(rd_mask[s] == ret.mask, $sformatf(
                "subchannel %0d mask %h, expected %h", s, rd_mask[s], ret.mask));
        end
      end
    end

    if (cyc == 0) check(offer_valid == '0, "offer in the first cycle after reset");
    if (cyc == 1) check(offer_valid == {H{1'b1}}, "a host without an offer in the second cycle");

    check(snap_empty == (snap_count == 0), $sformatf(
          "snap_empty %0b with %0d members", snap_empty, snap_count));
  endfunction

  function automatic int pick_owned(int h);
    if (owned[h].size() == 0) return -1;
    return owned[h][$urandom_range(owned[h].size()-1, 0)];
  endfunction

  function automatic int pick_busy();
    int h = $urandom_range(H - 1, 0);
    for (int i = 0; i < H; i++) begin
      int g = (h + i) % H;
      if (owned[g].size() > 0) return pick_owned(g);
    end
    return -1;
  endfunction

  // Prefer the oldest entries that are not done yet
  function automatic int pick_done();
    int h = $urandom_range(H - 1, 0);
    if ($urandom_range(1, 0) == 0) begin
      for (int i = 0; i < owned[h].size(); i++) begin
        if (!done[owned[h][i]]) return owned[h][i];
      end
    end
    return pick_busy();
  endfunction

  // Per-cycle stimulus of this cycle, kept between the drive and the update
  bit [H-1:0] took;
  int took_entry[H];
  logic [HF_DATA_W-1:0] took_data[H];
  logic [HF_MASK_W-1:0] took_mask[H];
  bit [H-1:0] freed;
  int freed_entry[H];
  int freed_slot[H];
  int marks[$];
  bit start;
  bit [H-1:0] start_hosts;

  // Check the outputs and drive the inputs of one cycle
  task automatic drive_cycle();
    check_outputs();
    marks.delete();

    // Take offers
    for (int h = 0; h < H; h++) begin
      took[h] = offer_valid[h] && used[h] < host_target[h] &&
          int'($urandom_range(99, 0)) < take_pct[h];
      took_entry[h] = int'(offer_entry[h]);
      took_data[h] = rand_data();
      took_mask[h] = {$urandom, $urandom};
    end

    // Free owned entries
    for (int h = 0; h < H; h++) begin
      freed[h] = 0;
      freed_entry[h] = 0;
      if (owned[h].size() > 0 && int'($urandom_range(99, 0)) < free_pct[h]) begin
        int slot = $urandom_range(owned[h].size() - 1, 0);
        if (pending_reads[owned[h][slot]] == 0) begin
          freed[h] = 1;
          freed_slot[h] = slot;
          freed_entry[h] = owned[h][slot];
        end
      end
    end

    // Read an unwritten entry in the first cycle after reset
    if (cyc == 0 && reset_read) begin
      req_active[0][1]  = 1;
      req_entry_q[0][1] = 0;
      pending_reads[0]++;
    end

    // Start new reads, source 1 sometimes
    for (int s = 0; s < S; s++) begin
      for (int src = 0; src < 2; src++) begin
        if (!req_active[s][src] && int'($urandom_range(99, 0)) < read_pct / (src + 1)) begin
          int entry;
          if (read_mode == ReadOneBank) begin
            entry = src == 0 && same_bank.size() > 0 ? same_bank[(cyc+s)%same_bank.size()] : -1;
          end else if (read_mode == ReadOwnBank) begin
            entry = src == 0 && own_bank[s % B].size() > 0 ? own_bank[s % B][cyc % own_bank[s % B].size()] : -1;
          end else if (fresh.size() > 0 && $urandom_range(3, 0) == 0) begin
            entry = fresh[$urandom_range(fresh.size()-1, 0)];
          end else begin
            entry = pick_busy();
          end
          for (int h = 0; h < H; h++) if (freed[h] && freed_entry[h] == entry) entry = -1;
          if (entry >= 0) begin
            req_active[s][src]  = 1;
            req_entry_q[s][src] = entry;
            pending_reads[entry]++;
          end
        end
      end
    end

    // Mark memory accesses done
    for (int s = 0; s < S; s++) begin
      for (int k = 0; k < 2; k++) begin
        if (int'($urandom_range(99, 0)) < done_pct) marks.push_back(pick_done());
        else marks.push_back(-1);
      end
    end

    start = int'($urandom_range(999, 0)) < snap_pct;
    start_hosts = H'($urandom);
    if (start && start_hosts == '0) start_hosts[0] = 1'b1;

    // Drive the cycle
    for (int h = 0; h < H; h++) begin
      take[h]       <= took[h];
      take_data[h]  <= took_data[h];
      take_mask[h]  <= took_mask[h];
      free_valid[h] <= freed[h];
      free_entry[h] <= HF_ENTRY_W'(freed_entry[h]);
    end
    for (int s = 0; s < S; s++) begin
      for (int src = 0; src < 2; src++) begin
        rd_req[s][src]   <= req_active[s][src];
        rd_entry[s][src] <= HF_ENTRY_W'(req_active[s][src] ? req_entry_q[s][src] : 0);
      end
      for (int k = 0; k < 2; k++) begin
        done_valid[s][k] <= marks[s*2+k] >= 0;
        done_entry[s][k] <= HF_ENTRY_W'(marks[s*2+k] >= 0 ? marks[s*2+k] : 0);
      end
    end
    snap_start <= start;
    snap_hosts <= start_hosts;
  endtask

  // Sample the grants and update the model with the edge that ends the cycle
  task automatic update_cycle();
    int new_fresh[$];

    begin
      bit [B-1:0] bank_wanted = '0;
      int grants_now = 0;
      for (int s = 0; s < S; s++) begin
        int src_sel = req_active[s][1] ? 1 : 0;
        bit any = req_active[s][0] || req_active[s][1];
        if (any) begin
          bank_wanted[req_entry_q[s][src_sel]/D] = 1'b1;
          req_cycles_total++;
        end
        check((rd_gnt[s] & ~{req_active[s][1], req_active[s][0]}) == '0, $sformatf(
              "subchannel %0d granted without a request", s));
        check(!(rd_gnt[s][0] && rd_gnt[s][1]), $sformatf("subchannel %0d got two grants", s));
        check(!(req_active[s][1] && rd_gnt[s][0]), $sformatf(
              "subchannel %0d source 0 won over source 1", s));
        if (rd_gnt[s] != '0) begin
          int   src = rd_gnt[s][1] ? 1 : 0;
          int   entry = req_entry_q[s][src];
          ret_t ret;
          ret.due   = cyc + 2;
          ret.src   = src[0];
          ret.known = data_known[entry];
          ret.data  = data_mem[entry];
          ret.mask  = mask_mem[entry];
          expect_q[s].push_back(ret);
          req_active[s][src] = 0;
          pending_reads[entry]--;
          grants_now++;
          grants_total++;
          req_wait[s] = 0;
        end else if (any) begin
          req_wait[s]++;
          if (req_wait[s] > max_req_wait) max_req_wait = req_wait[s];
          check(req_wait[s] <= 2 * S, $sformatf(
                "subchannel %0d waited %0d cycles for a grant", s, req_wait[s]));
        end
      end
      check(grants_now == $countones(bank_wanted), $sformatf(
            "%0d grants for %0d requested banks", grants_now, $countones(bank_wanted)));
    end

    // Update the model with the edge that ends this cycle
    for (int h = 0; h < H; h++) prev_used[h] = used[h];
    for (int b = 0; b < B; b++) prev_bank_free[b] = bank_free[b];

    if (start) begin
      snap_count = 0;
      for (int e = 0; e < E; e++) begin
        snap[e] = busy[e] && !done[e] && start_hosts[owner[e]];
        snap_count += int'(snap[e]);
      end
    end
    for (int i = 0; i < marks.size(); i++) begin
      if (marks[i] >= 0) begin
        done[marks[i]] = 1;
        if (snap[marks[i]]) begin
          snap[marks[i]] = 0;
          snap_count--;
          if (start) snap_races++;
        end
      end
    end
    for (int h = 0; h < H; h++) begin
      if (freed[h]) begin
        int entry = freed_entry[h];
        busy[entry] = 0;
        done[entry] = 0;
        if (snap[entry]) begin
          snap[entry] = 0;
          snap_count--;
          if (start) snap_races++;
        end
        used[h]--;
        bank_free[entry/D]++;
        owned[h].delete(freed_slot[h]);
      end
    end
    for (int h = 0; h < H; h++) begin
      if (took[h]) begin
        int entry = took_entry[h];
        busy[entry]  = 1;
        owner[entry] = h;
        done[entry]  = 0;
        if (start && start_hosts[h]) begin
          snap[entry] = 1;
          snap_count++;
          snap_races++;
        end
        data_known[entry] = 1;
        data_mem[entry]   = took_data[h];
        mask_mem[entry]   = took_mask[h];
        used[h]++;
        bank_free[entry/D]--;
        owned[h].push_back(entry);
        new_fresh.push_back(entry);
      end
    end
    fresh = new_fresh;
    cyc++;

    if (start) begin
      snap_starts++;
      model_snap_was_full = snap_count > 0;
    end else if (model_snap_was_full && snap_count == 0) begin
      snap_drains++;
      model_snap_was_full = 0;
    end

    // Pool invariants after the edge
    begin
      int total = 0;
      int charged = 0;
      for (int h = 0; h < H; h++) begin
        total += used[h];
        charged += (used[h] > R) ? used[h] : R;
        check(used[h] <= M, $sformatf("host %0d holds %0d entries", h, used[h]));
      end
      check(total <= E, $sformatf("%0d entries held", total));
      check(charged <= E, $sformatf("reservations broken, %0d charged", charged));
      if (shared_used() > peak_shared) peak_shared = shared_used();
      for (int h = 0; h < H; h++) if (used[h] > peak_used[h]) peak_used[h] = used[h];
    end

  endtask

  // Stop traffic on a rising edge, reset inside the cycle, release after a rising edge
  task automatic apply_reset(int cycles);
    @(posedge clk);
    tb_active = 0;
    drive_idle();
    #(rand_range(1, 9));
    rst_n = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      check(offer_valid == '0, "offer during reset");
      check(rd_valid == '0, "read return during reset");
      check(snap_empty == 1'b1, "snapshot not empty during reset");
    end
    @(posedge clk);
    #2;
    model_reset();
    rst_n = 1'b1;
    tb_active = 1;
  endtask

  always @(negedge clk) begin
    if (tb_active) begin
      drive_cycle();
      #1;
      update_cycle();
    end
  end

  function automatic void set_hosts(int take_p, int free_p, int target);
    for (int h = 0; h < H; h++) begin
      take_pct[h] = take_p;
      free_pct[h] = free_p;
      host_target[h] = target;
    end
  endfunction

  function automatic void set_traffic(int read_p, int done_p, int snap_p);
    read_pct = read_p;
    done_pct = done_p;
    snap_pct = snap_p;
  endfunction

  task automatic run(int cycles, string label);
    $display("%s: %s, %0d cycles", test_name, label, cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic void report_pool();
    int total = 0;
    for (int h = 0; h < H; h++) total += used[h];
    $display("%s:   held %0d, shared above reservation %0d of %0d, peak %0d", test_name, total,
             shared_used(), SharedTotal, peak_shared);
  endfunction

  // Random takes and frees with greedy, reserved and light hosts
  task automatic test_alloc();
    set_traffic(0, 0, 0);
    set_hosts(30, 30, R);
    take_pct[0] = 100;
    free_pct[0] = 0;
    host_target[0] = M + 1;
    run(1500, "one host climbs to its limit");
    report_pool();
    check(peak_used[0] == M, $sformatf("host 0 peaked at %0d entries", peak_used[0]));

    for (int h = 0; h < H; h++) begin
      if (h < (H + 1) / 2) begin
        take_pct[h] = 100;
        free_pct[h] = 2;
        host_target[h] = M + 1;
      end else if (h < H - 1 || H == 2) begin
        take_pct[h] = 80;
        free_pct[h] = 40;
        host_target[h] = R;
      end else begin
        take_pct[h] = 20;
        free_pct[h] = 20;
        host_target[h] = M + 1;
      end
    end
    run(6000, "greedy hosts fill the shared pool");
    report_pool();

    set_hosts(100, 3, M + 1);
    run(3000, "every host greedy");
    report_pool();

    // Ramp from empty with one host idle, whose reservation must survive
    for (int round = 0; round < 4; round++) begin
      set_hosts(0, 100, 0);
      run(300, "release everything");
      set_hosts(100, 0, M + 1);
      take_pct[H-1] = 0;
      run(200 + 37 * round, "all hosts but one ramp from empty");
      report_pool();
    end
    check(peak_shared >= SharedTotal - 4 * H || peak_shared >= (H + 1) / 2 * (M - R) - 2 * H,
          $sformatf("shared pool peaked at %0d of %0d", peak_shared, SharedTotal));

    for (int h = 0; h < H; h++) begin
      if (h < (H + 1) / 2) begin
        take_pct[h] = 10;
        free_pct[h] = 60;
      end else begin
        take_pct[h] = 100;
        free_pct[h] = 2;
        host_target[h] = M + 1;
      end
    end
    run(6000, "pool changes hands");
    report_pool();

    for (int h = 0; h < H; h++) begin
      take_pct[h] = rand_range(10, 100);
      free_pct[h] = rand_range(1, 60);
      host_target[h] = rand_range(R - 4, M + 1);
    end
    run(8000, "random host mix");
    report_pool();
    $display("%s:   longest offer wait %0d cycles, %0d entitled host cycles near a full pool",
             test_name, max_offer_wait, entitled_closed);
    if (H >= 4) check(entitled_closed > 100, "reservation never exercised with a full pool");
  endtask

  // Write then read the buffer from every subchannel and source
  task automatic test_wbuf();
    set_hosts(60, 8, M + 1);
    set_traffic(40, 0, 0);
    run(6000, "takes, frees and reads");
    check(grants_total > 1000, $sformatf("only %0d reads granted", grants_total));
    $display("%s:   %0d reads returned, longest grant wait %0d cycles", test_name, grants_total,
             max_req_wait);
  endtask

  // Read throughput under bank conflicts
  task automatic test_bank();
    longint grants_before;
    real rate;

    set_hosts(100, 0, R + 32);
    set_traffic(0, 0, 0);
    run(200, "fill the pool");

    // Random banks, every source keeps a request
    set_hosts(0, 0, 0);
    read_pct = 100;
    grants_before = grants_total;
    run(4000, "eight subchannels on random banks");
    rate = real'(grants_total - grants_before) / (4000.0 * S);
    $display("%s:   grant rate %0.3f per subchannel per cycle (%0.2f of %0d ports)", test_name,
             rate, rate * S, S);
    check(rate > 0.5, $sformatf("grant rate %0.3f", rate));

    // One bank for every subchannel
    read_pct = 0;
    run(10, "drain");
    same_bank.delete();
    for (int b = 0; b < B; b++) own_bank[b].delete();
    for (int h = 0; h < H; h++) begin
      foreach (owned[h][j]) begin
        if (owned[h][j] / D == 0) same_bank.push_back(owned[h][j]);
        own_bank[owned[h][j]/D].push_back(owned[h][j]);
      end
    end
    check(same_bank.size() >= 2, "too few entries in bank 0");
    read_mode = ReadOneBank;
    read_pct = 100;
    grants_before = grants_total;
    run(400, "eight subchannels on one bank");
    rate = real'(grants_total - grants_before) / (400.0 * S);
    $display("%s:   one shared bank gives %0.3f per subchannel per cycle", test_name, rate);
    check(grants_total - grants_before >= 398, "one bank does not give a read every cycle");

    // A bank of its own for every subchannel
    read_pct = 0;
    run(10, "drain");
    read_mode = ReadOwnBank;
    read_pct = 100;
    grants_before = grants_total;
    run(400, "every subchannel on its own bank");
    rate = real'(grants_total - grants_before) / (400.0 * S);
    $display("%s:   separate banks give %0.3f per subchannel per cycle", test_name, rate);
    check(grants_total - grants_before >= (400 - 2) * S, "separate banks do not read every cycle");
    read_pct  = 0;
    read_mode = ReadRandom;
    $display("%s:   longest grant wait %0d cycles", test_name, max_req_wait);
  endtask

  // Release snapshot with random done marks
  task automatic test_snap();
    set_hosts(50, 5, 60);
    set_traffic(0, 10, 0);
    run(400, "fill");
    set_traffic(0, 25, 3);
    run(12000, "snapshots with done marks and frees");
    set_hosts(50, 30, 60);
    set_traffic(0, 40, 20);
    run(6000, "busy snapshots");
    $display("%s:   %0d snapshots, %0d drained, %0d same-cycle updates", test_name, snap_starts,
             snap_drains, snap_races);
    check(snap_starts > 50, "too few snapshots");
    check(snap_drains > 20, "too few snapshots drained");
    check(snap_races > 0, "no same-cycle update at a snapshot start");
  endtask

  // Reset in mid-traffic, then traffic in the first cycle after
  task automatic test_reset();
    reset_read = 1;
    for (int round = 0; round < 6; round++) begin
      set_hosts(70, 10, M + 1);
      set_traffic(40, 5, 10);
      run(rand_range(300, 1500), $sformatf("traffic before reset %0d", round));
      apply_reset(rand_range(1, 4));
      set_hosts(100, 0, M + 1);
      set_traffic(0, 0, 300);
      run(4, "first cycles after reset");
      check(grants_total > 0, "no grant after reset");
    end
    set_hosts(70, 10, M + 1);
    set_traffic(40, 5, 10);
    run(2000, "traffic after the last reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "alloc";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_name = {"trk_", test_name, Suffix};
    $display("%s: seed %0d, %0d hosts, %0d subchannels", test_name, seed, H, S);

    passed = 0;
    failed = 0;
    max_offer_wait = 0;
    for (int h = 0; h < H; h++) peak_used[h] = 0;
    entitled_closed = 0;
    peak_shared = 0;
    grants_total = 0;
    req_cycles_total = 0;
    max_req_wait = 0;
    snap_starts = 0;
    snap_drains = 0;
    snap_races = 0;
    model_snap_was_full = 0;
    set_hosts(0, 0, 0);
    set_traffic(0, 0, 0);

    reset_read = 0;
    read_mode = ReadRandom;
    tb_active = 0;
    rst_n = 1'b0;
    drive_idle();
    apply_reset(3);

    case (test_name)
      "trk_alloc", "trk_alloc_small": test_alloc();
      "trk_wbuf", "trk_wbuf_small": test_wbuf();
      "trk_bank", "trk_bank_small": test_bank();
      "trk_snap", "trk_snap_small": test_snap();
      "trk_reset", "trk_reset_small": test_reset();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase

    // Let the last reads return
    set_hosts(0, 0, 0);
    set_traffic(0, 0, 0);
    run(2 * S + 4, "let the last reads return");
    for (int s = 0; s < S; s++) check(expect_q[s].size() == 0, "read return missing at the end");

    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

  initial begin
    #(WatchdogCycles * 10);
    $display("%s: watchdog expired at cycle %0d", test_name, cyc);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
