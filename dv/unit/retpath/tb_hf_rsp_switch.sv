// Response switch unit test

module tb_hf_rsp_switch;
  import hf_pkg::*;
  import retpath_tb_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int NumHosts = Cfg.NumHosts;
  localparam int NumSubch = Cfg.NumSubch;
  localparam int RandomCycles = 3000;
  localparam int QueueCycles = 6000;
  localparam int SatWarmup = 100;
  localparam int SatCycles = 2000;
  localparam int WaitBound = NumHosts * NumSubch;
  localparam int MaxErrors = 20;

  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [NumSubch-1:0][NumHosts-1:0] req;
  logic [NumHosts-1:0] host_open;
  logic [NumSubch-1:0] gnt_valid;
  logic [NumSubch-1:0][HF_HOST_W-1:0] gnt_host;
  logic [NumHosts-1:0] match;
  logic [NumSubch-1:0] rsp_valid;
  hf_int_rsp_t [NumSubch-1:0] rsp;
  logic [NumHosts-1:0] host_rsp_valid;
  hf_int_rsp_t [NumHosts-1:0] host_rsp;

  hf_rsp_switch #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .req_i           (req),
      .host_open_i     (host_open),
      .gnt_valid_o     (gnt_valid),
      .gnt_host_o      (gnt_host),
      .match_o         (match),
      .rsp_valid_i     (rsp_valid),
      .rsp_i           (rsp),
      .host_rsp_valid_o(host_rsp_valid),
      .host_rsp_o      (host_rsp)
  );

  rng_t rng;
  int grant_ptr[NumSubch];
  int accept_ptr[NumHosts];
  int wait_age[NumSubch][NumHosts];
  int max_wait;
  int cycle;
  int passed;
  int failed;
  int match_total;
  logic [NumHosts-1:0] exp_rsp_valid;
  hf_int_rsp_t exp_rsp[NumHosts];

  function automatic void fail(string msg);
    failed++;
    if (failed <= MaxErrors) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NumSubch; s++) grant_ptr[s] = 0;
    for (int h = 0; h < NumHosts; h++) accept_ptr[h] = 0;
    for (int s = 0; s < NumSubch; s++) for (int h = 0; h < NumHosts; h++) wait_age[s][h] = 0;
    exp_rsp_valid = '0;
  endfunction

  // One iSLIP iteration, written from the algorithm
  task automatic check_match();
    int offer[NumSubch];
    int pick[NumHosts];
    int matched_count;
    for (int s = 0; s < NumSubch; s++) begin
      offer[s] = -1;
      for (int k = 0; k < NumHosts && offer[s] < 0; k++) begin
        int h;
        h = (grant_ptr[s] + k) % NumHosts;
        if (req[s][h] && host_open[h]) offer[s] = h;
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      pick[h] = -1;
      for (int k = 0; k < NumSubch && pick[h] < 0; k++) begin
        int s;
        s = (accept_ptr[h] + k) % NumSubch;
        if (offer[s] == h) pick[h] = s;
      end
    end
    matched_count = 0;
    for (int s = 0; s < NumSubch; s++) begin
      bit accepted;
      accepted = offer[s] >= 0 && pick[offer[s]] == s;
      check(gnt_valid[s] == accepted, $sformatf("grant valid of subchannel %0d", s));
      if (accepted) begin
        check(int'(gnt_host[s]) == offer[s], $sformatf("grant host of subchannel %0d", s));
        grant_ptr[s] = (offer[s] + 1) % NumHosts;
        accept_ptr[offer[s]] = (s + 1) % NumSubch;
        matched_count++;
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      check(match[h] == (pick[h] >= 0), $sformatf("match of host %0d", h));
    end
    match_total += matched_count;

    // Age the requests that stay unserved
    for (int s = 0; s < NumSubch; s++) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (gnt_valid[s] && int'(gnt_host[s]) == h) begin
          wait_age[s][h] = 0;
        end else if (req[s][h] && host_open[h]) begin
          wait_age[s][h]++;
          if (wait_age[s][h] > max_wait) max_wait = wait_age[s][h];
        end else begin
          wait_age[s][h] = 0;
        end
      end
    end
  endtask

  // Drive responses to distinct hosts and check the routed ones
  task automatic drive_rsp();
    int order[NumHosts];
    for (int h = 0; h < NumHosts; h++) order[h] = h;
    for (int h = NumHosts - 1; h > 0; h--) begin
      int j;
      int tmp;
      j = int'(rng_below(rng, h + 1));
      tmp = order[h];
      order[h] = order[j];
      order[j] = tmp;
    end
    for (int s = 0; s < NumSubch; s++) begin
      rsp_valid[s] = rng_chance(rng, 60);
      rsp[s] = '0;
      rsp[s].kind = rng_chance(rng, 50) ? HF_RSP_DATA : HF_RSP_CPL;
      rsp[s].host = HF_HOST_W'(order[s%NumHosts]);
      rsp[s].tag = HF_TAG_W'(rng_next(rng));
      rsp[s].entry = HF_ENTRY_W'(rng_next(rng));
      rsp[s].data = rng_line(rng);
    end
  endtask

  task automatic check_rsp();
    for (int h = 0; h < NumHosts; h++) begin
      check(host_rsp_valid[h] == exp_rsp_valid[h], $sformatf("response valid of host %0d", h));
      if (host_rsp_valid[h] && exp_rsp_valid[h]) begin
        check(host_rsp[h] == exp_rsp[h], $sformatf("response payload of host %0d", h));
      end
    end
    exp_rsp_valid = '0;
    for (int s = 0; s < NumSubch; s++) begin
      if (rsp_valid[s]) begin
        exp_rsp_valid[rsp[s].host] = 1'b1;
        exp_rsp[rsp[s].host] = rsp[s];
      end
    end
  endtask

  task automatic step();
    #1;
    check_match();
    check_rsp();
    cycle++;
    @(negedge clk);
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    req = '0;
    host_open = '0;
    rsp_valid = '0;
    repeat (2) @(negedge clk);
    model_reset();
    rst_ni = 1'b1;
  endtask

  initial begin
    logic [NumSubch-1:0][NumHosts-1:0] pending;
    rng.state   = 64'h1357_9bdf_0246_8ace;
    rst_ni      = 1'b0;
    req         = '0;
    host_open   = '0;
    rsp_valid   = '0;
    rsp         = '0;
    cycle       = 0;
    passed      = 0;
    failed      = 0;
    match_total = 0;
    max_wait    = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Independent random matrices, with a reset in the middle
    $display("tb_hf_rsp_switch: random request matrices");
    for (int i = 0; i < RandomCycles; i++) begin
      if (i == RandomCycles / 2) begin
        $display("tb_hf_rsp_switch: reset in mid-traffic");
        do_reset();
      end
      for (int s = 0; s < NumSubch; s++) req[s] = NumHosts'(rng_next(rng));
      host_open = NumHosts'(rng_next(rng) | rng_next(rng));
      drive_rsp();
      step();
    end

    // Requests that stay until served, like return buffers with queued items
    $display("tb_hf_rsp_switch: persistent requests, %0d cycles", QueueCycles);
    max_wait = 0;
    pending  = '0;
    for (int i = 0; i < QueueCycles; i++) begin
      for (int s = 0; s < NumSubch; s++) begin
        for (int h = 0; h < NumHosts; h++) if (rng_chance(rng, 20)) pending[s][h] = 1'b1;
      end
      req       = pending;
      host_open = '1;
      for (int h = 0; h < NumHosts; h++) if (rng_chance(rng, 10)) host_open[h] = 1'b0;
      drive_rsp();
      #1;
      for (int s = 0; s < NumSubch; s++) if (gnt_valid[s]) pending[s][gnt_host[s]] = 1'b0;
      step();
    end
    $display("tb_hf_rsp_switch: longest wait of a requesting pair %0d cycles", max_wait);
    check(max_wait <= WaitBound, $sformatf("wait %0d above %0d", max_wait, WaitBound));

    // Saturated uniform load
    $display("tb_hf_rsp_switch: saturated %0dx%0d load", NumSubch, NumHosts);
    do_reset();
    max_wait  = 0;
    req       = '1;
    host_open = '1;
    rsp_valid = '0;
    repeat (SatWarmup) step();
    match_total = 0;
    for (int i = 0; i < SatCycles; i++) begin
      req       = '1;
      host_open = '1;
      step();
    end
    $display("tb_hf_rsp_switch: %0.3f matches per cycle, longest wait %0d cycles",
             real'(match_total) / real'(SatCycles), max_wait);
    check(match_total >= SatCycles * (NumSubch - 1), "saturated throughput");
    check(max_wait <= WaitBound, "saturated wait bound");

    $display("tb_hf_rsp_switch: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hf_rsp_switch failed");
    $finish;
  end

  initial begin
    #2ms;
    $display("tb_hf_rsp_switch: 0 passed, 1 failed (watchdog)");
    $fatal(1, "tb_hf_rsp_switch timed out");
  end

endmodule
