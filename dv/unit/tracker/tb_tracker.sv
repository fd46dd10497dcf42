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
  localparam int SharedLimit = SharedTotal >= 3 * H ? SharedTotal - 3 * H : -1;
  localparam int Ports = 3 * S;
  localparam int WatchdogCycles = 400000;

  // DUT signals
  logic clk;
  logic rst_n;
  logic [H-1:0] offer_valid;
  logic [H-1:0][HF_ENTRY_W-1:0] offer_entry;
  logic [H-1:0] take;
  logic [H-1:0][HF_DATA_W-1:0] take_data;
  logic [H-1:0][HF_MASK_W-1:0] take_mask;
  logic [S-1:0][1:0] rd_req;
  logic [S-1:0][1:0][HF_ENTRY_W-1:0] rd_entry;
  logic [S-1:0][1:0] rd_gnt;
  logic [S-1:0] rd_valid;
  logic [S-1:0] rd_src;
  logic [S-1:0][HF_DATA_W-1:0] rd_data;
  logic [S-1:0][HF_MASK_W-1:0] rd_mask;
  logic [S-1:0][1:0] done_valid;
  logic [S-1:0][1:0][HF_ENTRY_W-1:0] done_entry;
  logic [S-1:0][1:0][HF_HOST_W-1:0] done_host;
  logic [S-1:0] drop_valid;
  logic [S-1:0][HF_ENTRY_W-1:0] drop_entry;
  logic [S-1:0][HF_HOST_W-1:0] drop_host;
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
      .rd_req_i     (rd_req),
      .rd_entry_i   (rd_entry),
      .rd_gnt_o     (rd_gnt),
      .rd_valid_o   (rd_valid),
      .rd_src_o     (rd_src),
      .rd_data_o    (rd_data),
      .rd_mask_o    (rd_mask),
      .done_valid_i (done_valid),
      .done_entry_i (done_entry),
      .done_host_i  (done_host),
      .drop_valid_i (drop_valid),
      .drop_entry_i (drop_entry),
      .drop_host_i  (drop_host),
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
  bit released[E];
  bit snap[E];
  int snap_count;
  int pending_reads[E];
  bit data_known[E];
  logic [HF_DATA_W-1:0] data_mem[E];
  logic [HF_MASK_W-1:0] mask_mem[E];
  int used[H];
  int owned[H][$];
  int pend_free[$];
  int bank_free[B];
  int cyc;

  // State one and two cycles back, for the offers and the shared count
  int prev_used[H];
  int prev2_used[H];
  int prev_bank_free[B];
  bit [H-1:0] prev_offer_valid;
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
  int drop_pct;
  int oldest_pct;
  int burst_host;
  int burst_cycles;
  int burst_frees;
  int max_frees;
  int max_host_frees;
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

  function automatic int shared_one_back();
    int sum = 0;
    for (int h = 0; h < H; h++) if (prev_used[h] > R) sum += prev_used[h] - R;
    return sum;
  endfunction

  function automatic int shared_two_back();
    int sum = 0;
    for (int h = 0; h < H; h++) if (prev2_used[h] > R) sum += prev2_used[h] - R;
    return sum;
  endfunction

  // Offer rule of the cycle before: the count with the offer shown then, the
  // shared count as it stood then, and a free entry of the next bank that was
  // not on offer to another host
  function automatic bit offer_expected(int h);
    int bank = (h + cyc) % B;
    int other = (h + 1) % B;
    int projected = prev_used[h] + int'(prev_offer_valid[h]);
    int avail = prev_bank_free[bank] - ((other < H && prev_offer_valid[other]) ? 1 : 0);
    bit open = SharedLimit >= 0 && shared_two_back() <= SharedLimit;
    return projected < M && (projected < R || open) && avail > 0;
  endfunction

  function automatic void model_reset();
    for (int e = 0; e < E; e++) begin
      busy[e] = 0;
      done[e] = 0;
      released[e] = 0;
      snap[e] = 0;
      pending_reads[e] = 0;
      data_known[e] = 0;
    end
    snap_count = 0;
    for (int h = 0; h < H; h++) begin
      used[h] = 0;
      owned[h].delete();
      prev_used[h]  = 0;
      prev2_used[h] = 0;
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
    prev_offer_valid = '0;
    fresh.delete();
    pend_free.delete();
    cyc = 0;
  endfunction

  task automatic drive_idle();
    take       <= '0;
    take_data  <= '0;
    take_mask  <= '0;
    rd_req     <= '0;
    rd_entry   <= '0;
    done_valid <= '0;
    done_entry <= '0;
    done_host  <= '0;
    drop_valid <= '0;
    drop_entry <= '0;
    drop_host  <= '0;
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
      if (cyc >= 1) begin
        bit want = offer_expected(h);
        check(offer_valid[h] == want, $sformatf(
              "host %0d offer %0b, expected %0b with %0d entries",
              h,
              offer_valid[h],
              want,
              prev_used[h]
              ));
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

    // Compare the counts and the pool with the model. The shared count
    // follows the host counts one cycle late.
    for (int h = 0; h < H; h++) begin
      check(int'(u_dut.used_q[h]) == used[h], $sformatf(
            "host %0d count %0d, model %0d", h, u_dut.used_q[h], used[h]));
    end
    check(int'(u_dut.shared_q) == shared_one_back(), $sformatf(
          "shared count %0d, model %0d", u_dut.shared_q, shared_one_back()));
    for (int b = 0; b < B; b++) begin
      check($countones(u_dut.free_q[b]) == bank_free[b], $sformatf(
            "bank %0d has %0d free entries, model %0d", b, $countones(u_dut.free_q[b]), bank_free[b]
            ));
    end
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

  // Pick a busy entry of the host that no release names yet and no read waits
  // for, the oldest such entry at oldest_pct
  function automatic int pick_release(int h);
    int count = owned[h].size();
    int first;
    if (count == 0) return -1;
    first = int'($urandom_range(99, 0)) < oldest_pct ? 0 : $urandom_range(count - 1, 0);
    for (int i = 0; i < count; i++) begin
      int entry = owned[h][(first+i)%count];
      if (!released[entry] && pending_reads[entry] == 0) return entry;
    end
    return -1;
  endfunction

  // Per-cycle stimulus of this cycle, kept between the drive and the update
  bit [H-1:0] took;
  int took_entry[H];
  logic [HF_DATA_W-1:0] took_data[H];
  logic [HF_MASK_W-1:0] took_mask[H];
  int release_entry[S][3];
  bit start;
  bit [H-1:0] start_hosts;

  // Check the outputs and drive the inputs of one cycle
  task automatic drive_cycle();
    check_outputs();

    // Take offers
    for (int h = 0; h < H; h++) begin
      took[h] = offer_valid[h] && used[h] < host_target[h] &&
          int'($urandom_range(99, 0)) < take_pct[h];
      took_entry[h] = int'(offer_entry[h]);
      took_data[h] = rand_data();
      took_mask[h] = {$urandom, $urandom};
    end

    // Release entries through the two done marks and the drop of every
    // subchannel. A host's free rate is spread over all ports, so several
    // frees of one host can meet in a cycle. A burst gives every port to
    // one host.
    begin
      int frees_now = 0;
      int host_frees[H];
      for (int h = 0; h < H; h++) host_frees[h] = 0;
      for (int s = 0; s < S; s++) begin
        for (int port = 0; port < 3; port++) begin
          int h = burst_cycles > 0 ? burst_host : int'($urandom_range(H - 1, 0));
          int weight = port == 2 ? drop_pct : 100;
          int draw = int'($urandom_range(300 * S * 100 - 1, 0));
          release_entry[s][port] = -1;
          if (burst_cycles > 0 || draw < free_pct[h] * H * weight) begin
            int entry = pick_release(h);
            if (entry >= 0) begin
              release_entry[s][port] = entry;
              released[entry] = 1;
              frees_now++;
              host_frees[h]++;
            end
          end
        end
      end
      if (frees_now > max_frees) max_frees = frees_now;
      for (int h = 0; h < H; h++) begin
        if (host_frees[h] > max_host_frees) max_host_frees = host_frees[h];
      end
      if (burst_cycles > 0) begin
        burst_frees = frees_now;
        burst_cycles--;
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
          if (entry >= 0 && released[entry]) entry = -1;
          if (entry >= 0) begin
            req_active[s][src]  = 1;
            req_entry_q[s][src] = entry;
            pending_reads[entry]++;
          end
        end
      end
    end

    start = int'($urandom_range(999, 0)) < snap_pct;
    start_hosts = H'($urandom);
    if (start && start_hosts == '0) start_hosts[0] = 1'b1;

    // Drive the cycle
    for (int h = 0; h < H; h++) begin
      take[h]      <= took[h];
      take_data[h] <= took_data[h];
      take_mask[h] <= took_mask[h];
    end
    for (int s = 0; s < S; s++) begin
      for (int src = 0; src < 2; src++) begin
        rd_req[s][src]   <= req_active[s][src];
        rd_entry[s][src] <= HF_ENTRY_W'(req_active[s][src] ? req_entry_q[s][src] : 0);
      end
      for (int k = 0; k < 2; k++) begin
        int entry = release_entry[s][k];
        done_valid[s][k] <= entry >= 0;
        done_entry[s][k] <= HF_ENTRY_W'(entry >= 0 ? entry : 0);
        done_host[s][k]  <= HF_HOST_W'(entry >= 0 ? owner[entry] : 0);
      end
      drop_valid[s] <= release_entry[s][2] >= 0;
      drop_entry[s] <= HF_ENTRY_W'(release_entry[s][2] >= 0 ? release_entry[s][2] : 0);
      drop_host[s]  <= HF_HOST_W'(release_entry[s][2] >= 0 ? owner[release_entry[s][2]] : 0);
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
    for (int h = 0; h < H; h++) begin
      prev2_used[h] = prev_used[h];
      prev_used[h]  = used[h];
    end
    for (int b = 0; b < B; b++) prev_bank_free[b] = bank_free[b];
    prev_offer_valid = offer_valid;

    if (start) begin
      snap_count = 0;
      for (int e = 0; e < E; e++) begin
        snap[e] = busy[e] && !done[e] && start_hosts[owner[e]];
        snap_count += int'(snap[e]);
      end
    end
    // Done marks leave the snapshot at once
    for (int s = 0; s < S; s++) begin
      for (int k = 0; k < 2; k++) begin
        int entry = release_entry[s][k];
        if (entry >= 0) begin
          done[entry] = 1;
          if (snap[entry]) begin
            snap[entry] = 0;
            snap_count--;
            if (start) snap_races++;
          end
        end
      end
    end

    // Free the entries released in the cycle before
    foreach (pend_free[i]) begin
      int entry = pend_free[i];
      int h = owner[entry];
      int index[$] = owned[h].find_first_index(x) with (x == entry);
      busy[entry] = 0;
      done[entry] = 0;
      released[entry] = 0;
      if (snap[entry]) begin
        snap[entry] = 0;
        snap_count--;
        if (start) snap_races++;
      end
      used[h]--;
      bank_free[entry/D]++;
      check(index.size() == 1, $sformatf("entry %0d not held by host %0d", entry, h));
      if (index.size() == 1) owned[h].delete(index[0]);
    end
    pend_free.delete();
    for (int s = 0; s < S; s++) begin
      for (int port = 0; port < 3; port++) begin
        if (release_entry[s][port] >= 0) pend_free.push_back(release_entry[s][port]);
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

  function automatic void set_traffic(int read_p, int drop_p, int snap_p);
    read_pct = read_p;
    drop_pct = drop_p;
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
    set_traffic(0, 100, 0);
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
    $display("%s:   at most %0d frees in a cycle, %0d of one host", test_name, max_frees,
             max_host_frees);
    if (H >= 4) check(entitled_closed > 100, "reservation never exercised with a full pool");
    check(max_host_frees >= 3, $sformatf("%0d frees of one host at most", max_host_frees));
  endtask

  // Write then read the buffer from every subchannel and source
  task automatic test_wbuf();
    set_hosts(60, 8, M + 1);
    set_traffic(40, 50, 0);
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

  // Release snapshot with random done marks and drops
  task automatic test_snap();
    set_hosts(50, 5, 60);
    set_traffic(0, 30, 0);
    run(400, "fill");
    set_hosts(100, 100, 60);
    set_traffic(0, 60, 3);
    oldest_pct = 100;
    run(12000, "snapshots with done marks and drops");
    oldest_pct = 50;
    set_hosts(50, 30, 60);
    set_traffic(0, 100, 20);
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
      set_traffic(40, 50, 10);
      run(rand_range(300, 1500), $sformatf("traffic before reset %0d", round));
      apply_reset(rand_range(1, 4));
      set_hosts(100, 0, M + 1);
      set_traffic(0, 0, 300);
      run(4, "first cycles after reset");
      check(grants_total > 0, "no grant after reset");
    end
    set_hosts(70, 10, M + 1);
    set_traffic(40, 50, 10);
    run(2000, "traffic after the last reset");
  endtask

  // Free one entry of one host on every release port in a single cycle
  task automatic burst_once(int h, string label);
    burst_host   = h;
    burst_cycles = 1;
    burst_frees  = 0;
    run(3, label);
    check(burst_frees == Ports, $sformatf("%s: %0d of %0d ports freed", label, burst_frees, Ports));
  endtask

  // Every release port of the block frees entries of one host in one cycle
  task automatic test_burst();
    int held_before;

    // From the limit, where the host gets no offer
    set_traffic(0, 100, 0);
    set_hosts(0, 0, 0);
    take_pct[0] = 100;
    host_target[0] = M + 1;
    run(4 * M, "host 0 climbs to its limit");
    check(used[0] == M, $sformatf("host 0 holds %0d entries", used[0]));
    take_pct[0] = 0;
    run(4, "host 0 waits at its limit");
    check(offer_valid[0] == 1'b0, "offer to a host at its limit");
    held_before = used[0];
    burst_once(0, "burst at the limit");
    check(used[0] == held_before - Ports, $sformatf("host 0 holds %0d after the burst", used[0]));
    check(int'(u_dut.used_q[0]) == held_before - Ports, $sformatf(
          "tracker count %0d after the burst", u_dut.used_q[0]));
    take_pct[0] = 100;
    run(2 * Ports + 4 * B, "host 0 takes the freed entries again");
    check(used[0] == M, $sformatf("host 0 back at %0d entries", used[0]));

    // Across the reservation while the host takes in the same cycles
    set_hosts(0, 100, 0);
    run(4 * M, "release everything");
    check(used[0] == 0, $sformatf("host 0 still holds %0d", used[0]));
    set_hosts(0, 0, 0);
    take_pct[0] = 100;
    host_target[0] = R + 2;
    run(4 * (R + 2), "host 0 just above its reservation");
    host_target[0] = M + 1;
    held_before = used[0];
    burst_once(0, "burst across the reservation");
    $display("%s:   host 0 went from %0d to %0d entries around the burst", test_name, held_before,
             used[0]);
    check(used[0] < R, $sformatf("host 0 still above its reservation at %0d", used[0]));

    // Every host greedy, then one host gives back a burst
    set_hosts(100, 0, M + 1);
    run(2 * M, "every host greedy");
    report_pool();
    burst_once(H - 1, "burst with a full pool");
    run(4 * B, "the pool is taken again");
    report_pool();
    $display("%s:   at most %0d frees in a cycle, %0d of one host", test_name, max_frees,
             max_host_frees);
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
    oldest_pct = 50;
    burst_host = -1;
    burst_cycles = 0;
    burst_frees = 0;
    max_frees = 0;
    max_host_frees = 0;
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
      "trk_burst", "trk_burst_small": test_burst();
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
