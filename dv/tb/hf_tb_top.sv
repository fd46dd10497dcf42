// Hoarfrost-PMC top-level testbench

module hf_tb_top;
  import hf_pkg::*;
  import hf_tb_pkg::*;

  localparam int ResetCycles = 10;
  localparam longint DrainLimit = 30000;
  localparam longint WatchdogLimit = 5000;
  localparam longint FatalLimit = 64;
  localparam longint ReportPeriod = 5000;
  localparam longint ThroughputWarmup = 3000;
  localparam longint ThroughputWindow = 20000;
  localparam real ThroughputTarget = 0.85;
  localparam longint LatencyTarget = 20;
  localparam real WithholdDropLimit = 0.10;
  localparam longint SettleQuiet = 200;
  localparam longint SettleLimit = 4000;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  int unsigned seed = 1;
  string test_name = "random";
  longint budget = 200000;
  longint watchdog_limit = WatchdogLimit;
  bit finishing = 1'b0;
  bit follow_checked = 1'b0;
  logic [63:0] rng = 64'h1;
  logic [NumHosts-1:0] port_rst = '0;
  logic [NumHosts-1:0] host_rst_req;
  logic [NumHosts-1:0] port_rst_in;
  logic [1:0] commit_phase;

  // Host ports
  logic [NumHosts-1:0] host_req_valid;
  hf_host_req_t [NumHosts-1:0] host_req;
  logic [NumHosts-1:0] host_req_credit;
  logic [NumHosts-1:0] host_rsp_valid;
  hf_host_rsp_t [NumHosts-1:0] host_rsp;
  logic [NumHosts-1:0] host_rsp_credit;
  logic [NumHosts-1:0] host_fatal;
  logic [NumHosts-1:0] host_port_rst_done;

  // Subchannel ports
  logic [NumSubch-1:0] axi_aw_valid;
  hf_axi_ax_t [NumSubch-1:0] axi_aw;
  logic [NumSubch-1:0] axi_aw_ready;
  logic [NumSubch-1:0] axi_w_valid;
  hf_axi_w_t [NumSubch-1:0] axi_w;
  logic [NumSubch-1:0] axi_w_ready;
  logic [NumSubch-1:0] axi_b_valid;
  hf_axi_b_t [NumSubch-1:0] axi_b;
  logic [NumSubch-1:0] axi_b_ready;
  logic [NumSubch-1:0] axi_ar_valid;
  hf_axi_ax_t [NumSubch-1:0] axi_ar;
  logic [NumSubch-1:0] axi_ar_ready;
  logic [NumSubch-1:0] axi_r_valid;
  hf_axi_r_t [NumSubch-1:0] axi_r;
  logic [NumSubch-1:0] axi_r_ready;

  // Register and interrupt ports
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [HF_APB_ADDR_W-1:0] apb_paddr;
  logic [HF_APB_DATA_W-1:0] apb_pwdata;
  logic [HF_APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic msi_valid;
  logic [HF_MSI_DATA_W-1:0] msi_data;
  logic msi_ready = 1'b1;

  always #5 clk = ~clk;

  // Count cycles away from the sampling edge so every model sees one value
  always @(negedge clk) cycle++;

  // Pick the design: the default top, the layout top or its netlist
`ifdef HF_TB_GATE
  `define HF_TB_DUT hf_gate_pmc_pnr_top
`elsif HF_TB_PNR
  `define HF_TB_DUT hf_pmc_pnr_top
`else
  `define HF_TB_DUT hf_pmc_top #(.Cfg(Cfg))
`endif

  `HF_TB_DUT u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .host_req_valid_i    (host_req_valid),
      .host_req_i          (host_req),
      .host_req_credit_o   (host_req_credit),
      .host_rsp_valid_o    (host_rsp_valid),
      .host_rsp_o          (host_rsp),
      .host_rsp_credit_i   (host_rsp_credit),
      .host_fatal_o        (host_fatal),
      .host_port_rst_i     (port_rst_in),
      .host_port_rst_done_o(host_port_rst_done),
      .axi_aw_valid_o      (axi_aw_valid),
      .axi_aw_o            (axi_aw),
      .axi_aw_ready_i      (axi_aw_ready),
      .axi_w_valid_o       (axi_w_valid),
      .axi_w_o             (axi_w),
      .axi_w_ready_i       (axi_w_ready),
      .axi_b_valid_i       (axi_b_valid),
      .axi_b_i             (axi_b),
      .axi_b_ready_o       (axi_b_ready),
      .axi_ar_valid_o      (axi_ar_valid),
      .axi_ar_o            (axi_ar),
      .axi_ar_ready_i      (axi_ar_ready),
      .axi_r_valid_i       (axi_r_valid),
      .axi_r_i             (axi_r),
      .axi_r_ready_o       (axi_r_ready),
      .apb_psel_i          (apb_psel),
      .apb_penable_i       (apb_penable),
      .apb_pwrite_i        (apb_pwrite),
      .apb_paddr_i         (apb_paddr),
      .apb_pwdata_i        (apb_pwdata),
      .apb_prdata_o        (apb_prdata),
      .apb_pready_o        (apb_pready),
      .apb_pslverr_o       (apb_pslverr),
      .msi_valid_o         (msi_valid),
      .msi_data_o          (msi_data),
      .msi_ready_i         (msi_ready)
  );
  `undef HF_TB_DUT

  // Show the host links the port reset input a cycle late, as the host ports register it. A
  // host link raises the input itself for a reset timed against its own beats.
  logic [NumHosts-1:0] port_rst_seen;

  assign port_rst_in = port_rst | host_rst_req;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) port_rst_seen <= '0;
    else port_rst_seen <= port_rst_in;
  end

  // Setup and access phase of a commit on APB
  logic commit_access;
  logic [HF_APB_ADDR_W-1:0] commit_addr = '1;
  logic [HF_APB_DATA_W-1:0] commit_go = '0;
  assign commit_access = apb_psel && apb_pwrite && apb_paddr == commit_addr &&
      (apb_pwdata & commit_go) != 0;
  assign commit_phase = {commit_access && apb_penable, commit_access && !apb_penable};

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    hf_tb_host #(
        .Host(h)
    ) u_host (
        .clk_i       (clk),
        .rst_ni      (rst_ni),
        .seed_i      (seed),
        .req_valid_o (host_req_valid[h]),
        .req_o       (host_req[h]),
        .req_credit_i(host_req_credit[h]),
        .rsp_valid_i (host_rsp_valid[h]),
        .rsp_i       (host_rsp[h]),
        .rsp_credit_o   (host_rsp_credit[h]),
        .fatal_i        (host_fatal[h]),
        .port_rst_i     (port_rst_seen[h] || reg_rst[h]),
        .port_rst_done_i(host_port_rst_done[h]),
        .commit_phase_i (commit_phase),
        .port_rst_req_o (host_rst_req[h])
    );
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_mem
    hf_tb_axi_mem #(
        .Subch(s)
    ) u_mem (
        .clk_i     (clk),
        .rst_ni    (rst_ni),
        .seed_i    (seed),
        .aw_valid_i(axi_aw_valid[s]),
        .aw_i      (axi_aw[s]),
        .aw_ready_o(axi_aw_ready[s]),
        .w_valid_i (axi_w_valid[s]),
        .w_i       (axi_w[s]),
        .w_ready_o (axi_w_ready[s]),
        .b_valid_o (axi_b_valid[s]),
        .b_o       (axi_b[s]),
        .b_ready_i (axi_b_ready[s]),
        .ar_valid_i(axi_ar_valid[s]),
        .ar_i      (axi_ar[s]),
        .ar_ready_o(axi_ar_ready[s]),
        .r_valid_o (axi_r_valid[s]),
        .r_o       (axi_r[s]),
        .r_ready_i (axi_r_ready[s])
    );
  end

  hf_tb_apb u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  // Watch for a stall and for the cycle budget
  longint seen_progress = 0;
  longint progress_cycle = 0;
  always @(posedge clk) begin
    if (progress != seen_progress || !rst_ni) begin
      seen_progress  = progress;
      progress_cycle = cycle;
    end else if (total_outstanding() > 0 && cycle - progress_cycle > watchdog_limit) begin
      tb_error($sformatf(
               "watchdog: no progress for %0d cycles with %0d requests outstanding",
               watchdog_limit,
               total_outstanding()
               ));
      finish(1'b0);
    end
    if (cycle > budget) begin
      tb_error($sformatf("cycle budget of %0d exceeded", budget));
      finish(1'b0);
    end
  end

  // Test support

  function automatic void finish(bit check_memory);
    int checked;
    int mismatches;
    if (finishing) return;
    finishing = 1'b1;
    if (check_memory) begin
      mismatches = hf_model_check_memory(checked);
      if (mismatches > 0) begin
        tb_error($sformatf("memory: %0d of %0d lines differ from the model", mismatches, checked));
      end else begin
        $display("[%0d] memory: %0d lines match the model", cycle, checked);
        tb_pass(checked);
      end
    end
    $display("[%0d] model: reads %0d clean %0d corrected %0d poison %0d uncorrectable %0d", cycle,
             hf_model_stat(StatReads), hf_model_stat(StatClean), hf_model_stat(StatCorrected),
             hf_model_stat(StatPoison), hf_model_stat(StatUncorr));
    $display("[%0d] model: axi errors %0d miscorrections %0d unknown %0d writes %0d partial %0d",
             cycle, hf_model_stat(StatAxiErr), hf_model_stat(StatMiscorrect), hf_model_stat(
             StatUnknown), hf_model_stat(StatWrites), hf_model_stat(StatPartial));
    $display("[%0d] model: decode errors %0d permission errors %0d memory errors %0d", cycle,
             hf_model_stat(StatDecodeErr), hf_model_stat(StatPermErr), hf_model_stat(StatMemErr));
    $display("[%0d] apb: %0d reads %0d writes %0d refused, %0d commits", cycle, apb_reads,
             apb_writes, apb_refused, commit_count);
    if (hf_model_follow_errors() != 0) begin
      tb_error(
          $sformatf(
          "model: %0d writes or scrubs on the ports it cannot account for", hf_model_follow_errors()
          ));
    end else begin
      $display("[%0d] model: every write and scrub on the ports accounted for%s", cycle,
               follow_checked ? "" : ", background reads still open were not closed");
      tb_pass();
    end
    if (passed == 0) tb_error("no check ran");
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    hf_model_finish((failed != 0) ? 1 : 0);
  endfunction

  function automatic void set_defaults();
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = 1'b0;
      issue_pct[h] = 50;
      rd_pct[h] = 50;
      ptl_pct[h] = 30;
      poison_pct[h] = 0;
      miss_pct[h] = 0;
      hot_pct[h] = 0;
      credit_pct[h] = 80;
      credit_hold[h] = 1'b0;
      credit_extra[h] = 1'b0;
      max_outstanding[h] = HF_TAGS;
      timeout_ok[h] = 1'b0;
      expect_fatal[h] = 1'b0;
      subch_mask[h] = '1;
      hot_lines[h].delete();
      dir_q[h].delete();
      outstanding[h] = 0;
      credits_held[h] = 0;
      rsp_given[h] = 0;
      fatal_seen[h] = 1'b0;
      fatal_cycle[h] = 0;
      violation_cycle[h] = 0;
      rsp_count[h] = 0;
      timeout_count[h] = 0;
      race_refused[h] = 0;
      rd_lat_sum[h] = 0;
      rd_lat_count[h] = 0;
      last_latency[h] = 0;
      fw_timeout_ingress[h] = 0;
      fw_timeout_left[h] = 0;
      credit_reserve[h] = 0;
      discarded[h] = 0;
      edge_sent[h] = 0;
      edge_wire_cycle[h] = -1;
      pulse_wire_cycle[h] = -1;
      record_wire_cycle[h] = -1;
      rsp_wire_cycle[h].delete();
      reg_rst[h] = 1'b0;
      prst_active[h] = 1'b0;
      prst_ever[h] = 1'b0;
      prst_count[h] = 0;
      prst_old[h] = 0;
      prst_req_cycle[h] = -1;
      prst_done_cycle[h] = -1;
      prst_exit_cycle[h] = -1;
      first_credit_cycle[h] = -1;
      first_req_cycle[h] = -1;
      old_tags[h].delete();
    end
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 20;
      wr_latency[s] = 10;
      latency_jitter[s] = 10;
      ar_ready_pct[s] = 100;
      aw_ready_pct[s] = 100;
      w_ready_pct[s] = 100;
      reorder[s] = 1'b1;
      ar_count[s] = 0;
      aw_count[s] = 0;
      host_ar_cycle[s] = 0;
      host_ar_line[s] = -1;
      host_ar_id[s] = -1;
      host_r_cycle[s] = 0;
      host_rd_peak[s] = 0;
      host_wr_peak[s] = 0;
    end
    apb_q.delete();
  endfunction

  // Subchannel ports with no command outstanding
  int mem_open_cmds[NumSubch];
  for (genvar s = 0; s < NumSubch; s++) begin : g_mem_open
    assign mem_open_cmds[s] = g_mem[s].u_mem.open_cmds;
  end

  function automatic bit ports_idle();
    for (int s = 0; s < NumSubch; s++) begin
      if (mem_open_cmds[s] != 0 || axi_ar_valid[s] || axi_aw_valid[s] || axi_w_valid[s]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Wait for the scrubber and the sparing engine to go quiet, then close the background reads
  // that wrote nothing, so a missing write-back fails the test. A test that leaves a sparing run
  // going keeps its ports busy, and its open reads stay open.
  task automatic settle_background();
    longint start = cycle;
    longint quiet = 0;
    while (quiet < SettleQuiet && cycle - start < SettleLimit) begin
      run_cycles(1);
      quiet = ports_idle() ? quiet + 1 : 0;
    end
    if (quiet < SettleQuiet) begin
      $display("[%0d] model: subchannel ports still busy %0d cycles after the last response",
               cycle, SettleLimit);
      return;
    end
    follow_checked = 1'b1;
    void'(hf_model_follow_settle());
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    reset_count++;
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  task automatic run_cycles(longint count);
    for (longint i = 0; i < count; i++) begin
      @(posedge clk);
      if (cycle % ReportPeriod == 0) begin
        $display("[%0d] %s: outstanding %0d, passed %0d, failed %0d", cycle, test_name,
                 total_outstanding(), passed, failed);
      end
    end
  endtask

  function automatic bit requests_pending();
    for (int h = 0; h < NumHosts; h++) begin
      if (!fatal_seen[h] && (outstanding[h] > 0 || dir_q[h].size() > 0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_idle(longint limit = DrainLimit);
    longint start = cycle;
    while (requests_pending() && cycle - start < limit) run_cycles(1);
    if (requests_pending()) begin
      tb_error($sformatf("not idle after %0d cycles, %0d outstanding", limit, total_outstanding()));
    end
  endtask

  task automatic wait_host_idle(int host, longint limit = DrainLimit);
    longint start = cycle;
    while ((outstanding[host] > 0 || dir_q[host].size() > 0) && cycle - start < limit) begin
      run_cycles(1);
    end
    if (outstanding[host] > 0) begin
      tb_error($sformatf(
               "host %0d not idle after %0d cycles, %0d outstanding", host, limit, outstanding[host]
               ));
    end
  endtask

  // Stop traffic, give every credit and wait for the last response
  task automatic drain();
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = 1'b0;
      credit_hold[h] = 1'b0;
      credit_pct[h] = 100;
    end
    wait_idle();
  endtask

  function automatic void push(int host, hf_opcode_e opcode, logic [HF_HOST_LINE_W-1:0] addr,
                               logic [HF_MASK_W-1:0] mask = '1, bit poison = 1'b0,
                               bit after_idle = 1'b0);
    dir_req_t req;
    req = '{default: '0};
    req.opcode = opcode;
    req.addr = addr;
    req.mask = (opcode == HF_OP_WR) ? '1 : mask;
    req.poison = poison;
    req.data = rng_line(rng);
    req.tag = AnyTag;
    req.wait_idle = after_idle;
    dir_q[host].push_back(req);
  endfunction

  function automatic void push_violation(
      int host, logic [2:0] opcode, logic [HF_HOST_LINE_W-1:0] addr, logic [HF_MASK_W-1:0] mask,
      int tag, bit ignore_credit, bit front);
    dir_req_t req;
    req = '{default: '0};
    req.opcode = opcode;
    req.addr = addr;
    req.mask = mask;
    req.data = rng_line(rng);
    req.tag = tag;
    req.violation = 1'b1;
    req.ignore_credit = ignore_credit;
    if (front) dir_q[host].push_front(req);
    else dir_q[host].push_back(req);
  endfunction

  function automatic logic [HF_HOST_LINE_W-1:0] any_line(int unsigned subch);
    return host_addr(subch, longint'(rng_next(rng) & 64'h1fff_ffff));
  endfunction

  function automatic logic [HF_HOST_LINE_W-1:0] any_addr();
    return any_line(rng_below(rng, NumSubch));
  endfunction

  function automatic longint sub_line(int host, logic [HF_HOST_LINE_W-1:0] addr);
    int subch;
    longint line;
    void'(hf_model_decode(host, longint'(addr), subch, line));
    return line;
  endfunction

  function automatic void random_traffic(int host);
    gen_en[host] = 1'b1;
    issue_pct[host] = 20 + rng_below(rng, 70);
    rd_pct[host] = 40 + rng_below(rng, 30);
    ptl_pct[host] = 30;
    poison_pct[host] = 3;
    miss_pct[host] = 2;
    hot_pct[host] = 40;
    credit_pct[host] = 20 + rng_below(rng, 81);
    for (int i = 0; i < 16; i++) begin
      hot_lines[host].push_back((i < 4) ? host_addr(i, longint'(64 * i + 1)) : any_addr());
    end
  endfunction

  function automatic void random_memory(int ready_pct);
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 5 + rng_below(rng, 60);
      wr_latency[s] = 2 + rng_below(rng, 30);
      latency_jitter[s] = rng_below(rng, 40);
      ar_ready_pct[s] = ready_pct + rng_below(rng, 100 - ready_pct);
      aw_ready_pct[s] = ready_pct + rng_below(rng, 100 - ready_pct);
      w_ready_pct[s] = ready_pct + rng_below(rng, 100 - ready_pct);
      reorder[s] = 1'b1;
    end
  endfunction

  // Random accesses, half of them to mapped registers, never a commit
  function automatic void random_apb(int count);
    apb_op_t op;
    int offsets[$];
    foreach (reg_table[offset]) offsets.push_back(offset);
    for (int i = 0; i < count; i++) begin
      op = '{check: ApbRandom, default: '0};
      op.write = rng_below(rng, 2) == 1;
      op.addr = HF_APB_ADDR_W'(rng_next(rng)) & ~HF_APB_ADDR_W'(3);
      if (rng_below(rng, 2) == 0) op.addr = HF_APB_ADDR_W'(offsets[rng_below(rng, offsets.size())]);
      op.data = HF_APB_DATA_W'(rng_next(rng));
      if (op.write && int'(op.addr) == reg_offset("COMMIT")) op.data[0] = 1'b0;
      apb_q.push_back(op);
    end
  endfunction

  `include "hf_tb_tests_corr.svh"

  // Directed tests

  task automatic test_rd_basic();
    for (int h = 0; h < NumHosts; h++) begin
      for (int s = 0; s < NumSubch; s++) begin
        for (int k = 0; k < 4; k++) push(h, HF_OP_RD, any_line(s));
      end
      push(h, HF_OP_RD, '0);
      push(h, HF_OP_RD, HF_HOST_LINE_W'((64'(NumSubch) * HF_DEFAULT_SLOTS << HF_EXT_LINE_W) - 1));
    end
    wait_idle();
  endtask

  task automatic test_wr_full();
    logic [HF_HOST_LINE_W-1:0] addr;
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < 16; i++) begin
        addr = any_addr();
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
      end
    end
    wait_idle();
  endtask

  task automatic test_wr_partial();
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_MASK_W-1:0] masks[$];
    masks = '{
        64'h1,
        64'h8000_0000_0000_0000,
        64'h5555_5555_5555_5555,
        64'haaaa_aaaa_aaaa_aaaa,
        64'h0000_0000_ffff_ffff,
        64'hffff_ffff_0000_0000,
        64'hffff_ffff_ffff_fffe,
        64'h0000_00ff_0000_0000,
        64'h7fff_ffff_ffff_ffff
    };
    for (int h = 0; h < NumHosts; h++) begin
      foreach (masks[m]) begin
        addr = any_addr();
        push(h, HF_OP_WR_PTL, addr, masks[m]);
        push(h, HF_OP_RD, addr);
        addr = any_addr();
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_WR_PTL, addr, masks[m]);
        push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
        push(h, HF_OP_RD, addr);
      end
    end
    wait_idle();
  endtask

  task automatic test_poison();
    logic [HF_HOST_LINE_W-1:0] addr;
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < 4; i++) begin
        addr = any_addr();
        push(h, HF_OP_WR, addr, '1, 1'b1);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, 64'hff, 1'b1);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, 64'hff00);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
      end
    end
    wait_idle();
  endtask

  task automatic test_decode_miss();
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_HOST_LINE_W-1:0] window_end;
    window_end = HF_HOST_LINE_W'(64'(NumSubch) * HF_DEFAULT_SLOTS << HF_EXT_LINE_W);
    for (int h = 0; h < NumHosts; h++) begin
      push(h, HF_OP_RD, window_end - 1);
      push(h, HF_OP_RD, window_end);
      push(h, HF_OP_WR, window_end);
      push(h, HF_OP_WR_PTL, window_end, 64'h1);
      push(h, HF_OP_RD, '1);
      for (int i = 0; i < 8; i++) begin
        addr = window_end + HF_HOST_LINE_W'(rng_next(rng) & 64'hff_ffff_ffff);
        if (addr < window_end) addr[39] = 1'b1;
        push(h, hf_opcode_e'(i % 3), addr, 64'hf0);
      end
      push(h, HF_OP_RD, any_addr());
    end
    wait_idle();
  endtask

  // Window 1 of every host points at the first extents of the next host
  task automatic test_perm_err();
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [31:0] base;
    logic [31:0] ctrl;
    int owner;
    base = 32'(NumSubch * HF_DEFAULT_SLOTS);
    for (int h = 0; h < NumHosts; h++) begin
      owner = (h + 1) % NumHosts;
      ctrl = (32'd3 << reg_const("HF_PMC_WIN_CTRL_WAYS_SHIFT")) |
          reg_const("HF_PMC_WIN_CTRL_GRAN_4K") |
          (32'(owner * HF_DEFAULT_SLOTS) << reg_const("HF_PMC_WIN_CTRL_LOCAL_SHIFT"));
      apb_push(1'b1, reg_offset($sformatf("WIN_BASE[%0d][1]", h)), reg_const("HF_PMC_WIN_BASE_VALID"
               ) | base);
      apb_push(1'b1, reg_offset($sformatf("WIN_SIZE[%0d][1]", h)), 32'(NumSubch));
      apb_push(1'b1, reg_offset($sformatf("WIN_CTRL[%0d][1]", h)), ctrl);
    end
    apb_commit();
    apb_wait();
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < 8; i++) begin
        addr = (HF_HOST_LINE_W'(base) << HF_EXT_LINE_W) +
            HF_HOST_LINE_W'(rng_next(rng) & ((64'(NumSubch) << HF_EXT_LINE_W) - 1));
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
        push(h, HF_OP_RD, any_addr());
      end
    end
    wait_idle();
    if (hf_model_stat(StatPermErr) == 0)
      tb_error("perm_err: the model predicted no permission error");

    // Close the windows again
    for (int h = 0; h < NumHosts; h++)
      apb_push(1'b1, reg_offset($sformatf("WIN_BASE[%0d][1]", h)), 0);
    apb_commit();
    apb_wait();
    test_rd_basic();
  endtask

  task automatic test_axi_rresp();
    logic [HF_HOST_LINE_W-1:0] addr;
    int subch;
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < 3; i++) begin
        subch = rng_below(rng, NumSubch);
        addr  = any_line(subch);
        hf_model_set_resp_err(subch, sub_line(h, addr), 1, 0);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, 64'hf);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_RD, any_addr());
      end
    end
    wait_idle();
  endtask

  task automatic test_axi_bresp();
    logic [HF_HOST_LINE_W-1:0] addr;
    int subch;
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < 3; i++) begin
        subch = rng_below(rng, NumSubch);
        addr  = any_line(subch);
        hf_model_set_resp_err(subch, sub_line(h, addr), 0, 1);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_WR_PTL, addr, 64'hff00);
        push(h, HF_OP_RD, addr);
        addr = any_addr();
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
      end
    end
    wait_idle();
  endtask

  task automatic test_same_line();
    logic [HF_HOST_LINE_W-1:0] addr;
    random_memory(50);
    for (int round = 0; round < 2; round++) begin
      for (int h = 0; h < NumHosts; h++) begin
        addr = (round == 0) ? host_addr(h % NumSubch, longint'(256) + longint'(h)) : any_addr();
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
        push(h, HF_OP_RD, addr);
        for (int i = 0; i < 70; i++) push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, 64'h00ff_00ff_00ff_00ff);
        push(h, HF_OP_WR_PTL, addr, 64'hff00_ff00_ff00_ff00);
        push(h, HF_OP_RD, addr);
        push(h, HF_OP_WR_PTL, addr, 64'h1);
        push(h, HF_OP_WR, addr);
        push(h, HF_OP_RD, addr);
      end
    end
    wait_idle();
  endtask

  task automatic test_ptl_poisoned();
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_HOST_LINE_W-1:0] bad[$];
    logic [HF_HOST_LINE_W-1:0] other;
    int subch;
    int rank;

    // Partial write to a poisoned line
    for (int h = 0; h < NumHosts; h++) begin
      addr = any_addr();
      push(h, HF_OP_WR, addr, '1, 1'b1);
      push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
      push(h, HF_OP_RD, addr);
      push(h, HF_OP_WR_PTL, addr, 64'h1);
      push(h, HF_OP_RD, addr);
    end
    wait_idle();

    // Partial write to a line with two failed devices
    subch = 3;
    rank  = 0;
    hf_model_set_fault(subch, rank, 2, FaultXor, longint'(rng_next(rng) | 64'h1));
    hf_model_set_fault(subch, rank, 5, FaultXor, longint'(rng_next(rng) | 64'h1));
    for (int i = 0; i < 6; i++) begin
      addr = any_line(subch);
      bad.push_back(addr);
      push(0, HF_OP_WR, addr);
      push(0, HF_OP_RD, addr);
      push(0, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
      push(0, HF_OP_RD, addr);
    end
    other = any_line(subch);
    push(0, HF_OP_RD, other);
    wait_idle();

    // Once the devices recover the merged lines must still read poisoned
    hf_model_clear_faults();
    foreach (bad[i]) push(0, HF_OP_RD, bad[i]);
    push(0, HF_OP_RD, other);
    wait_idle();
  endtask

  task automatic test_dev_fault();
    logic [HF_HOST_LINE_W-1:0] addr;
    int faulty[6] = '{1, 2, 5, 6, 4, 7};
    hf_model_set_fault(1, 0, 3, FaultXor, 64'h01);
    hf_model_set_fault(2, 1, 8, FaultXor, longint'(rng_next(rng) | 64'h1));
    hf_model_set_fault(5, 2, 9, FaultStuck, longint'(rng_next(rng)));
    hf_model_set_fault(6, 3, 0, FaultXor, longint'(rng_next(rng) | 64'h1));
    hf_model_set_fault(6, 3, 7, FaultXor, longint'(rng_next(rng) | 64'h1));
    hf_model_set_fault(4, 0, 6, FaultXor, 64'h0000_5a00_0c00_0f03);
    for (int rank = 0; rank < HF_RANKS; rank++) begin
      hf_model_set_fault(7, rank, 2 + rank, FaultGarbage, longint'(rng_next(rng)));
    end
    $display("[%0d] dev_fault: corrector %0s in the model", cycle,
             hf_model_corrector() != 0 ? "present" : "absent");
    if (hf_model_corrector() == 0) tb_error("dev_fault: single-device faults need the corrector");

    // Keep sparing and marking off
    engines_setup();
    for (int h = 0; h < NumHosts; h++) begin
      foreach (faulty[f]) begin
        for (int i = 0; i < 4; i++) begin
          addr = any_line(faulty[f]);
          push(h, HF_OP_RD, addr);
          push(h, HF_OP_WR, addr);
          push(h, HF_OP_RD, addr);
          addr = any_line(faulty[f]);
          push(h, HF_OP_WR_PTL, addr, rng_next(rng) | 64'h1);
          push(h, HF_OP_RD, addr);
        end
      end
      push(h, HF_OP_RD, any_line(0));
    end
    wait_idle();
    run_cycles(CorrScrubSettle);
    check_scrub_follow(1'b1);
    check_corr_records();
  endtask

  task automatic test_random();
    int subch;
    random_memory(40);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    hf_model_set_fault(rng_below(rng, NumSubch), rng_below(rng, HF_RANKS), rng_below(rng, HF_DEVICES
                       ), FaultXor, longint'(rng_next(rng) | 64'h1));
    subch = 2 % NumSubch;
    hf_model_set_resp_err(subch, sub_line(2 % NumHosts, host_addr(subch, 64'h81)), 1, 0);
    hot_lines[2%NumHosts].push_back(host_addr(subch, 64'h81));
    hf_model_set_resp_err(subch, sub_line(5 % NumHosts, host_addr(subch, 64'h82)), 0, 1);
    hot_lines[5%NumHosts].push_back(host_addr(subch, 64'h82));
    random_apb(16);
    run_cycles(15000);
    random_apb(16);
    run_cycles(5000);
    drain();
  endtask

  task automatic test_reset();
    longint start_count[NumHosts];
    random_memory(60);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    run_cycles(2000 + longint'(rng_below(rng, 500)));
    for (int round = 0; round < 2; round++) begin
      $display("[%0d] reset: asserting rst_ni with %0d requests outstanding", cycle,
               total_outstanding());
      @(negedge clk);
      reset_count++;
      rst_ni = 1'b0;

      // Queue traffic and an APB access for the first cycle after reset
      for (int h = 0; h < NumHosts; h++) begin
        issue_pct[h]   = 100;
        start_count[h] = rsp_count[h];
      end
      random_apb(2);
      repeat (3 + rng_below(rng, 20)) @(negedge clk);
      rst_ni = 1'b1;
      $display("[%0d] reset: released", cycle);
      run_cycles(PartitionLoadCycles + 200);
      for (int h = 0; h < NumHosts; h++) begin
        if (rsp_count[h] == start_count[h]) begin
          tb_error($sformatf(
                   "host %0d got no response in the first %0d cycles after reset",
                   h,
                   PartitionLoadCycles + 200
                   ));
        end
        issue_pct[h] = 20 + rng_below(rng, 70);
      end
      run_cycles(2500 + longint'(rng_below(rng, 500)));
    end
    drain();
  endtask

  task automatic test_withhold();
    longint base_count[NumHosts];
    longint base_lat[NumHosts];
    longint base_lat_n[NumHosts];
    real base_tput;
    real hold_tput;
    real base_latency;
    real hold_latency;
    longint sum;
    longint lat;
    longint lat_n;
    longint phase_cycles = 6000;
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 40;
      latency_jitter[s] = 10;
    end
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = 1'b1;
      issue_pct[h] = 100;
      rd_pct[h] = 67;
      ptl_pct[h] = 10;
      credit_pct[h] = 100;
    end
    timeout_ok[0] = 1'b1;
    run_cycles(2000);

    // Baseline with every host behaving
    for (int h = 0; h < NumHosts; h++) begin
      base_count[h] = rsp_count[h];
      base_lat[h]   = rd_lat_sum[h];
      base_lat_n[h] = rd_lat_count[h];
    end
    run_cycles(phase_cycles);
    sum   = 0;
    lat   = 0;
    lat_n = 0;
    for (int h = 1; h < NumHosts; h++) begin
      sum += rsp_count[h] - base_count[h];
      lat += rd_lat_sum[h] - base_lat[h];
      lat_n += rd_lat_count[h] - base_lat_n[h];
    end
    base_tput = real'(sum) / real'(phase_cycles);
    base_latency = (lat_n > 0) ? real'(lat) / real'(lat_n) : 0.0;

    // Host 0 stops returning response credits
    credit_hold[0] = 1'b1;
    run_cycles(1500);
    for (int h = 0; h < NumHosts; h++) begin
      base_count[h] = rsp_count[h];
      base_lat[h]   = rd_lat_sum[h];
      base_lat_n[h] = rd_lat_count[h];
    end
    run_cycles(phase_cycles);
    sum   = 0;
    lat   = 0;
    lat_n = 0;
    for (int h = 1; h < NumHosts; h++) begin
      sum += rsp_count[h] - base_count[h];
      lat += rd_lat_sum[h] - base_lat[h];
      lat_n += rd_lat_count[h] - base_lat_n[h];
    end
    hold_tput = real'(sum) / real'(phase_cycles);
    hold_latency = (lat_n > 0) ? real'(lat) / real'(lat_n) : 0.0;

    $display("withhold: hosts 1-7 responses per cycle %.3f baseline, %.3f with host 0 withholding",
             base_tput, hold_tput);
    $display("withhold: hosts 1-7 mean read latency %.1f baseline, %.1f with host 0 withholding",
             base_latency, hold_latency);
    $display("withhold: host 0 has %0d requests outstanding", outstanding[0]);
    if (hold_tput < (1.0 - WithholdDropLimit) * base_tput) begin
      tb_error($sformatf(
               "withhold: other hosts lost %.1f%% of their throughput",
               100.0 * (1.0 - hold_tput / base_tput)
               ));
    end else begin
      tb_pass();
    end
    drain();
  endtask

  task automatic test_throughput();
    longint start_ar[NumSubch];
    longint start_aw[NumSubch];
    longint commands;
    real per_port;
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 80;
      wr_latency[s] = 20;
      latency_jitter[s] = 0;
    end
    for (int h = 0; h < NumHosts; h++) begin
      gen_en[h] = 1'b1;
      issue_pct[h] = 100;
      rd_pct[h] = 67;
      ptl_pct[h] = 0;
      credit_pct[h] = 100;
    end
    run_cycles(ThroughputWarmup);
    for (int s = 0; s < NumSubch; s++) begin
      start_ar[s] = ar_count[s];
      start_aw[s] = aw_count[s];
    end
    run_cycles(ThroughputWindow);
    commands = 0;
    for (int s = 0; s < NumSubch; s++) begin
      commands += ar_count[s] - start_ar[s] + aw_count[s] - start_aw[s];
      $display("throughput: subch %0d %0d reads %0d writes", s, ar_count[s] - start_ar[s],
               aw_count[s] - start_aw[s]);
    end
    per_port = real'(commands) / real'(ThroughputWindow * NumSubch);
    $display("throughput: %.3f AXI commands per cycle per port over %0d cycles (target %.2f)",
             per_port, ThroughputWindow, ThroughputTarget);
    if (per_port < ThroughputTarget) begin
      tb_error($sformatf("throughput %.3f below target %.2f", per_port, ThroughputTarget));
    end else begin
      tb_pass();
    end
    drain();
  endtask

  // Take the memory time of the host's own read out of its response age
  function automatic longint read_cycles(int subch, logic [HF_HOST_LINE_W-1:0] addr);
    longint line = sub_line(0, addr);
    if (host_ar_line[subch] != line || host_r_cycle[subch] < host_ar_cycle[subch]) begin
      tb_error($sformatf("subch %0d: no host read of line 0x%08x answered (last AR line 0x%08x)",
                         subch, line, host_ar_line[subch]));
    end
    return longint'(last_latency[0]) - 1 - (host_r_cycle[subch] - host_ar_cycle[subch]);
  endfunction

  task automatic test_latency();
    logic [HF_HOST_LINE_W-1:0] addr;
    int subch;
    longint latency;
    longint worst = 0;
    longint total = 0;
    int count = 32;
    for (int s = 0; s < NumSubch; s++) begin
      rd_latency[s] = 10;
      latency_jitter[s] = 0;
    end
    credit_pct[0] = 100;
    run_cycles(PartitionLoadCycles + 50);
    for (int i = 0; i < count; i++) begin
      subch = i % NumSubch;
      addr = any_line(subch);
      push(0, HF_OP_RD, addr);
      wait_idle(2000);
      latency = read_cycles(subch, addr);
      total += latency;
      if (latency > worst) worst = latency;
      run_cycles(20);
    end
    $display(
        "latency: unloaded read %0d cycles worst, %.1f mean, memory time excluded (target %0d)",
        worst, real'(total) / real'(count), LatencyTarget);
    if (worst > LatencyTarget) begin
      tb_error($sformatf("latency %0d above target %0d", worst, LatencyTarget));
    end else begin
      tb_pass();
    end
  endtask

  // Protocol errors: one host turns fatal and the others keep going
  task automatic proto_start(int victim);
    random_memory(70);
    for (int h = 0; h < NumHosts; h++) random_traffic(h);
    for (int h = 0; h < NumHosts; h++) miss_pct[h] = 0;
    expect_fatal[victim] = 1'b1;
    run_cycles(1500);
    gen_en[victim] = 1'b0;
  endtask

  task automatic proto_finish(int victim);
    longint start = cycle;
    while (!fatal_seen[victim] && cycle - start < FatalLimit) run_cycles(1);
    if (!fatal_seen[victim]) begin
      tb_error($sformatf("host %0d not fatal %0d cycles after the violation", victim, FatalLimit));
    end else begin
      $display("[%0d] host %0d fatal %0d cycles after the violation", cycle, victim,
               fatal_cycle[victim] - violation_cycle[victim]);
      tb_pass();
    end
    dir_q[victim].delete();
    for (int s = 0; s < NumSubch; s++) ar_ready_pct[s] = 70 + rng_below(rng, 31);
    for (int h = 0; h < NumHosts; h++) subch_mask[h] = '1;
    start = rsp_count[(victim+1)%NumHosts];
    run_cycles(3000);
    if (rsp_count[(victim+1)%NumHosts] == start) begin
      tb_error(
          $sformatf(
          "host %0d made no progress after host %0d turned fatal", (victim + 1) % NumHosts, victim
          ));
    end
    drain();
    if (!host_fatal[victim]) tb_error($sformatf("host %0d left the fatal state", victim));
  endtask

  task automatic test_proto_tag(int victim);
    proto_start(victim);
    wait_host_idle(victim);
    for (int s = 0; s < NumSubch; s++) rd_latency[s] = 200;
    push(victim, HF_OP_RD, any_addr());
    push_violation(victim, HF_OP_RD, any_addr(), '0, ReuseTag, 1'b0, 1'b0);
    proto_finish(victim);
  endtask

  task automatic test_proto_opcode(int victim);
    proto_start(victim);
    push_violation(victim, 3'(3 + rng_below(rng, 5)), any_addr(), '1, AnyTag, 1'b0, 1'b0);
    proto_finish(victim);
  endtask

  task automatic test_proto_mask(int victim);
    proto_start(victim);
    if (rng_below(rng, 2) == 0) begin
      push_violation(victim, HF_OP_WR, any_addr(), rng_next(rng) & ~64'h1, AnyTag, 1'b0, 1'b0);
    end else begin
      push_violation(victim, HF_OP_WR_PTL, any_addr(), '0, AnyTag, 1'b0, 1'b0);
    end
    proto_finish(victim);
  endtask

  task automatic test_proto_credit(int victim);
    longint start;
    int zero_run = 0;
    proto_start(victim);

    // Stall subchannel 0 so the victim's reads back up into its ingress queue
    for (int h = 0; h < NumHosts; h++) subch_mask[h] = '1 << 1;
    wait_host_idle(victim);
    ar_ready_pct[0] = 0;
    for (int i = 0; i < 64; i++) push(victim, HF_OP_RD, any_line(0));
    start = cycle;
    while (zero_run < 50 && cycle - start < 5000) begin
      run_cycles(1);
      zero_run = (credits_held[victim] == 0) ? zero_run + 1 : 0;
    end
    if (zero_run < 50) tb_error($sformatf("host %0d still holds request credits", victim));
    push_violation(victim, HF_OP_RD, any_line(1), '0, AnyTag, 1'b1, 1'b1);
    proto_finish(victim);
  endtask

  task automatic test_proto_rsp_credit(int victim);
    longint start;
    proto_start(victim);
    credit_pct[victim] = 100;
    start = cycle;
    while (rsp_given[victim] < RspCreditMax && cycle - start < 5000) run_cycles(1);
    credit_extra[victim] = 1'b1;
    proto_finish(victim);
  endtask

  // Requests held past their timeout by withheld response credits, on every host
  task automatic test_timeout();
    int count[NumHosts];
    longint traffic_count[NumHosts];

    // Checked traffic of hosts 1 to 7 before the hold
    for (int h = 1; h < NumHosts; h++) begin
      random_traffic(h);
      issue_pct[h] = 5;
      miss_pct[h]  = 0;
      traffic_count[h] = rsp_count[h];
    end
    run_cycles(PartitionLoadCycles + 1500);
    for (int h = 1; h < NumHosts; h++) gen_en[h] = 1'b0;
    wait_idle();
    for (int h = 1; h < NumHosts; h++) begin
      if (rsp_count[h] == traffic_count[h]) begin
        tb_error($sformatf("timeout: host %0d got no response before the hold", h));
      end
    end

    // Every host withholds its response credits. A port still holding credits of the traffic
    // before answers that many requests normally, so each host sends as many more. No
    // response can move once they are used, so the watchdog is stretched over the hold.
    for (int h = 0; h < NumHosts; h++) begin
      count[h] = (h == 0) ? 40 : 8;
      timeout_ok[h] = 1'b1;
      credit_hold[h] = 1'b1;
      for (int i = 0; i < count[h] + rsp_given[h]; i++) begin
        push(h, hf_opcode_e'(rng_below(rng, 3)), any_addr(), rng_next(rng) | 64'h1);
      end
    end
    watchdog_limit = TimeoutCycles + 4 * Cfg.TimeoutPrescale + WatchdogLimit;
    run_cycles(TimeoutCycles + 4 * Cfg.TimeoutPrescale);
    $display("[%0d] timeout: every host returns its response credits", cycle);
    for (int h = 0; h < NumHosts; h++) begin
      credit_hold[h] = 1'b0;
      credit_pct[h]  = 100;
    end
    wait_idle();
    watchdog_limit = WatchdogLimit;
    for (int h = 0; h < NumHosts; h++) begin
      if (timeout_count[h] != longint'(count[h])) begin
        tb_error($sformatf("timeout: host %0d, %0d of %0d held requests timed out", h,
                           timeout_count[h], count[h]));
      end else begin
        tb_pass();
      end
    end

    // Reuse the tags at once
    for (int i = 0; i < 32; i++) push(0, hf_opcode_e'(rng_below(rng, 3)), any_addr(), 64'hff);
    for (int h = 1; h < NumHosts; h++) begin
      for (int i = 0; i < 8; i++) push(h, hf_opcode_e'(rng_below(rng, 3)), any_addr(), 64'hff);
    end
    wait_idle();
    drain();
  endtask

  `include "hf_tb_tests_regs.svh"

  task automatic test_apb();
    random_apb(16);
    for (int h = 0; h < NumHosts; h++) begin
      random_traffic(h);
      issue_pct[h] = 20;
    end
    run_cycles(PartitionLoadCycles + 100);
    random_apb(64);
    while (apb_q.size() > 0) run_cycles(1);
    run_cycles(20);
    drain();
  endtask

  `include "hf_tb_tests_contain.svh"
  `include "hf_tb_tests_err.svh"

  `include "hf_tb_tests_ext.svh"
  `include "hf_tb_tests_edge.svh"
  `include "hf_tb_tests_scrub.svh"
  `include "hf_tb_tests_random.svh"
  `include "hf_tb_tests_cover.svh"
  `include "hf_tb_tests_silent.svh"

  initial begin
    int corrector;
    corrector = -1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("corrector=%d", corrector));
    rng = rng_seed(seed, 1000);
    hf_model_init(NumHosts, NumSubch, corrector);
    hf_model_features(int'(Cfg.ScrubEn), int'(Cfg.SparingEn));
    set_defaults();
    commit_addr = HF_APB_ADDR_W'(reg_offset("COMMIT"));
    commit_go = reg_const("HF_PMC_COMMIT_GO");
    $display("[%0d] %s: seed %0d, %0s build, corrector %0s", cycle, test_name, seed,
             Cfg.ScrubEn ? "default" : "minimal", hf_model_corrector() != 0 ? "present" : "absent");

    // Give rst_ni a falling edge before the first clock edge so the flops leave their random
    // values through the asynchronous reset
    #2 rst_ni = 1'b0;
    apply_reset(ResetCycles);

    case (test_name)
      "rd_basic": test_rd_basic();
      "wr_full": test_wr_full();
      "wr_partial": test_wr_partial();
      "poison": test_poison();
      "decode_miss": test_decode_miss();
      "perm_err": test_perm_err();
      "perm_pool": test_perm_pool();
      "ext_release_inflight": test_ext_release_inflight();
      "ext_stall_dr8": test_ext_stall_dr8();
      "ext_withhold_dr9": test_ext_withhold_dr9();
      "ext_reassign_r21": test_ext_reassign_r21();
      "ext_share": test_ext_share();
      "ext_events": test_ext_events();
      "ext_timeout_closed": test_ext_timeout_closed();
      "ext_random": test_ext_random();
      "ext_release_retry": test_ext_release_retry();
      "axi_rresp": test_axi_rresp();
      "axi_bresp": test_axi_bresp();
      "same_line": test_same_line();
      "ptl_poisoned": test_ptl_poisoned();
      "dev_fault": test_dev_fault();
      "random": test_random();
      "reset": test_reset();
      "withhold": test_withhold();
      "throughput": test_throughput();
      "latency": test_latency();
      "proto_tag": test_proto_tag(rng_below(rng, NumHosts));
      "proto_opcode": test_proto_opcode(rng_below(rng, NumHosts));
      "proto_mask": test_proto_mask(rng_below(rng, NumHosts));
      "proto_credit": test_proto_credit(rng_below(rng, NumHosts));
      "proto_rsp_credit": test_proto_rsp_credit(rng_below(rng, NumHosts));
      "timeout": test_timeout();
      "port_reset": test_port_reset();
      "apb": test_apb();
      "corr_latency": test_corr_latency();
      "throughput_dead": test_throughput_dead();
      "rst_first": test_rst_first();
      "prst_abort": test_prst_each(1'b0);
      "prst_drain": test_prst_each(1'b1);
      "prst_pulse": test_prst_pulse();
      "prst_reg": test_prst_reg();
      "prst_rmw_abort": test_prst_rmw(RmwAbort);
      "prst_rmw_drain": test_prst_rmw(RmwDrain);
      "prst_rmw_fatal": test_prst_rmw(RmwFatal);
      "prst_rmw_degraded": test_prst_rmw_degraded();
      "fatal_tag": test_fatal_reset(ProtoTag);
      "fatal_opcode": test_fatal_reset(ProtoOpcode);
      "fatal_mask": test_fatal_reset(ProtoMask);
      "fatal_credit": test_fatal_reset(ProtoCredit);
      "fatal_rsp_credit": test_fatal_reset(ProtoRspCredit);
      "prst_target_abort": test_prst_target(TargetAbort);
      "prst_target_drain": test_prst_target(TargetDrain);
      "prst_target_low": test_prst_target(TargetLowWeight);
      "prst_corrector": test_prst_corrector();
      "prst_timing": test_prst_timing();
      "tag_reuse_edge": test_tag_reuse_edge();
      "timeout_race": test_timeout_race();
      "prst_edge": test_prst_edge();
      "proto_late_fatal": test_proto_late_fatal();
      "bind_err_race": test_bind_err_race();
      "reg_map": test_reg_map();
      "reg_commit": test_reg_commit();
      "reg_reset": test_reg_reset();
      "inject": test_inject();
      "inject_poison": test_inject_poison();
      "dev_fail": test_dev_fail();
      "dev_refused": test_dev_refused();
      "evq_overflow": test_evq_overflow();
      "msi": test_msi();
      "counts": test_err_counts();
      "ptl_uncorr": test_ptl_uncorr();
      "fw_timeout_early": test_fw_timeout_early();
      "fw_timeout_late": test_fw_timeout_late();
      "wr_timeout_order": test_wr_timeout_order();
      "spare_gradual": test_spare_gradual();
      "scrub_race": test_scrub_race();
      "scrub_read_race": test_scrub_read_race();
      "ptl_uncorr_scrub": test_ptl_uncorr_scrub();
      "storm_dr2": test_storm_dr2();
      "spare_bresp": test_spare_bresp();
      "spare_rate": test_spare_rate();
      "spare_stop": test_spare_stop();
      "spare_stop_open": test_spare_stop_open();
      "spare_restart_slow": test_spare_restart_slow();
      "spare_stop_kept": test_spare_stop_kept();
      "patrol": test_patrol();
      "bg_ids": test_bg_ids();
      "random_all": test_random_all();
      "rmw_backup": test_rmw_backup();
      "spare_patrol": test_spare_patrol();
      "spare_merge": test_spare_merge();
      "silent_wr": test_silent(4, 0, 0);
      "silent_rd": test_silent(4, 100, 100);
      "silent_mix": test_silent(4, 67, 0);
      "silent_three": test_silent(3, 0, 0);
      "silent_rd_busy": test_silent(4, 100, 100, SilentBusyLatency, 0, 100);
      "silent_wr_busy": test_silent(4, 0, 0, SilentBusyLatency, 0, 100);
      "silent_three_rd_busy": test_silent(3, 100, 100, SilentBusyLatency, 0, 100);
      "silent_three_wr_busy": test_silent(3, 0, 0, SilentBusyLatency, 0, 100);
      "silent_one_rd_busy": test_silent(4, 100, 100, SilentBusyLatency, 0, 100, 1'b1);
      "silent_one_wr_busy": test_silent(4, 0, 0, SilentBusyLatency, 0, 100, 1'b1);
      "silent_mix_busy": test_silent(4, 67, 67, SilentBusyLatency, 0, 100);
      "silent_ptl_rd_busy": test_silent(4, 100, 0, SilentBusyLatency, 0, 100, 1'b0, 100);
      "silent_ptl_wr_busy": test_silent(4, 0, 0, SilentBusyLatency, 0, 100, 1'b0, 100);
      "silent_seven_rd_busy": test_silent(7, 100, 100, SilentBusyLatency, 0, 100);
      "silent_seven_wr_busy": test_silent(7, 0, 0, SilentBusyLatency, 0, 100);
      "silent_first_wr_busy": test_silent_busy(1, 0, SilentFirstOnly);
      "silent_first_three_wr_busy": test_silent_busy(3, 0, SilentFirstOnly);
      "silent_first_four_wr_busy": test_silent_busy(4, 0, SilentFirstOnly);
      "silent_first_four_rd_busy": test_silent_busy(4, 100, SilentFirstOnly);
      "silent_late_four_wr_busy": test_silent_busy(4, 0, SilentLate);
      "silent_late_four_rd_busy": test_silent_busy(4, 100, SilentLate);
      "silent_late_four_mix_busy": test_silent_busy(4, 67, SilentLate);
      "silent_late_seven_wr_busy": test_silent_busy(7, 0, SilentLate);
      "silent_late_seven_rd_busy": test_silent_busy(7, 100, SilentLate);
      "silent_fill_four_rd_busy": test_silent_fill(4, 100);
      "silent_fill_four_mix_busy": test_silent_fill(4, 67);
      "silent_probe": test_silent_probe();
      "ctx_cap_max": test_ctx_cap(reg_const("HF_PMC_CTX_CAP_RD_MASK") |
                                  reg_const("HF_PMC_CTX_CAP_WR_MASK"));
      "ctx_held": test_ctx_held();
      "ctx_cap_all": test_ctx_cap((32'(Cfg.RdCtx - Cfg.RdCtxRsv) <<
                                   reg_const("HF_PMC_CTX_CAP_RD_SHIFT")) |
                                  (32'(Cfg.WrCtx - Cfg.WrCtxRsv) <<
                                   reg_const("HF_PMC_CTX_CAP_WR_SHIFT")));
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    drain();
    settle_background();
    finish(1'b1);
  end

endmodule
