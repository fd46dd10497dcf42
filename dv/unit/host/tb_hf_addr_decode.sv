// Address decoder unit test

module tb_hf_addr_decode;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int unsigned Requests = 20000;
  localparam int unsigned CycleLimit = 400000;

  typedef struct {
    hf_pipe_t    in;
    logic        dec_err;
    logic [2:0]  subch;
    logic [31:0] line;
    int          window;
  } expect_t;

  logic clk;
  logic rst_n;
  hf_window_t [HF_WINDOWS-1:0] windows;
  logic in_valid;
  hf_pipe_t in_req;
  logic in_ready;
  logic out_valid;
  hf_pipe_t out_req;
  logic out_ready;

  int passed;
  int failed;
  int cycle;
  int sent;
  int received;
  int hits_per_case[2][4];
  int misses;
  expect_t expected[$];
  logic [63:0] rng;

  hf_addr_decode #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .window_i   (windows),
      .in_valid_i (in_valid),
      .in_i       (in_req),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_req),
      .out_ready_i(out_ready)
  );

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Draw from a fixed-seed xorshift generator
  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic logic [63:0] next_rand64();
    return {next_rand(), next_rand()};
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("addr_decode: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference decode written from the window definition with plain integers
  function automatic expect_t model(hf_pipe_t req);
    expect_t result;
    longint unsigned addr;
    longint unsigned base_line;
    longint unsigned limit_line;
    longint unsigned offset;
    longint unsigned local_line;
    int unsigned gran;
    int unsigned ways;
    result.in = req;
    result.dec_err = 1'b1;
    result.subch = '0;
    result.line = '0;
    result.window = -1;
    addr = longint'(req.addr);
    for (int w = 0; w < HF_WINDOWS; w++) begin
      base_line  = longint'(windows[w].base) * (64'd1 << 22);
      limit_line = base_line + longint'(windows[w].size) * (64'd1 << 22);
      if (windows[w].valid && addr >= base_line && addr < limit_line) begin
        offset = addr - base_line;
        gran = windows[w].gran_4k ? 64 : 4;
        ways = 1 << windows[w].ways_log2;
        result.subch = 3'(int'(windows[w].first_subch) + int'((offset / gran) % ways));
        local_line = (offset / (gran * ways)) * gran + (offset % gran);
        local_line = local_line + longint'(windows[w].local_base) * (64'd1 << 22);
        result.line = local_line[31:0];
        result.window = w;
        result.dec_err = int'(result.subch) >= Cfg.NumSubch;
        if (result.dec_err) begin
          result.subch = '0;
          result.line  = '0;
        end
        break;
      end
    end
    return result;
  endfunction

  // Draw a window set with overlaps and every way count and granularity
  task automatic draw_windows();
    for (int w = 0; w < HF_WINDOWS; w++) begin
      logic [1:0] ways_log2;
      windows[w]             = '0;
      windows[w].valid       = (next_rand() % 8) != 0;
      windows[w].base        = HF_WIN_UNIT_W'(next_rand() % 64);
      windows[w].size        = HF_WIN_UNIT_W'(1 + next_rand() % 24);
      ways_log2              = 2'(next_rand());
      windows[w].ways_log2   = ways_log2;
      windows[w].gran_4k     = next_rand() % 2 == 1;
      windows[w].first_subch = 3'(next_rand()) & ~3'((1 << ways_log2) - 1);
      windows[w].local_base  = HF_EXT_SLOT_W'(next_rand());
      if (next_rand() % 16 == 0) begin
        windows[w].base = HF_WIN_UNIT_W'(next_rand());
        windows[w].size = HF_WIN_UNIT_W'(next_rand());
      end
    end
  endtask

  // Aim most requests inside some window, the rest anywhere
  function automatic hf_pipe_t draw_request();
    hf_pipe_t req;
    int w;
    req = '0;
    req.opcode = hf_opcode_e'(next_rand() % 3);
    req.tag = HF_TAG_W'(next_rand());
    req.gen = HF_GEN_W'(next_rand());
    req.mask = next_rand64();
    req.poison = next_rand() % 2 == 1;
    for (int i = 0; i < HF_DATA_W / 32; i++) req.data[32*i+:32] = next_rand();
    w = next_rand() % HF_WINDOWS;
    if (next_rand() % 5 != 0) begin
      req.addr = HF_HOST_LINE_W'((longint'(windows[w].base) << 22) +
                                 (next_rand64() % ((longint'(windows[w].size) << 22) + 1)));
    end else begin
      req.addr = HF_HOST_LINE_W'(next_rand64());
    end
    return req;
  endfunction

  // Compare one output against the model
  task automatic check_output(expect_t exp);
    hf_pipe_t want;
    want = exp.in;
    want.dec_err = exp.dec_err;
    want.subch = exp.subch;
    want.line = exp.line;
    want.perm = HF_PERM_NONE;
    check(out_req == want, $sformatf(
          "addr %h: got err %0d subch %0d line %h, want err %0d subch %0d line %h",
          exp.in.addr,
          out_req.dec_err,
          out_req.subch,
          out_req.line,
          exp.dec_err,
          exp.subch,
          exp.line
          ));
  endtask

  // Drive requests and check results at the falling edge
  initial begin
    int reset_at;
    bit in_fired;
    rng = 64'h5eed_0001_dec0_de01;
    passed = 0;
    failed = 0;
    cycle = 0;
    sent = 0;
    received = 0;
    misses = 0;
    hits_per_case = '{default: 0};
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_req = '0;
    out_ready = 1'b0;
    draw_windows();
    reset_at = Requests / 2;
    in_fired = 1'b0;
    $display("addr_decode: start, %0d requests", Requests);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (received < Requests) begin
      @(negedge clk);
      cycle++;
      if (in_fired) begin
        in_valid = 1'b0;
        in_fired = 1'b0;
      end

      // Reset once in mid-traffic and send in the first cycle after it
      if (sent == reset_at) begin
        reset_at = -1;
        rst_n = 1'b0;
        in_valid = 1'b0;
        @(negedge clk);
        cycle++;
        received += expected.size();
        expected.delete();
        rst_n = 1'b1;
        $display("addr_decode: reset in mid-traffic at cycle %0d", cycle);
        in_req   = draw_request();
        in_valid = 1'b1;
      end else if (!in_valid && sent < Requests && next_rand() % 4 != 0) begin
        in_req   = draw_request();
        in_valid = 1'b1;
      end
      out_ready = next_rand() % 3 != 0;
      if (next_rand() % 500 == 0) draw_windows();
      #1;

      // Check the result leaving at the next edge
      if (out_valid && out_ready) begin
        check(expected.size() != 0, "output without request");
        if (expected.size() != 0) check_output(expected.pop_front());
        received++;
        if (received % 5000 == 0) $display("addr_decode: %0d results checked", received);
      end

      // Model the request entering at the next edge
      if (in_valid && in_ready) begin
        expect_t exp;
        exp = model(in_req);
        expected.push_back(exp);
        if (exp.dec_err) begin
          misses++;
        end else begin
          hits_per_case[windows[exp.window].gran_4k][windows[exp.window].ways_log2]++;
        end
        sent++;
        in_fired = 1'b1;
      end

      if (cycle > CycleLimit) begin
        check(1'b0, "watchdog expired");
        break;
      end
    end

    check(expected.size() == 0, "results left over");
    check(misses > Requests / 20, $sformatf("too few misses (%0d)", misses));
    for (int g = 0; g < 2; g++) begin
      for (int w = 0; w < 4; w++) begin
        check(hits_per_case[g][w] > 100, $sformatf(
              "gran %0d ways %0d hit %0d times", g, w, hits_per_case[g][w]));
      end
    end
    $display("addr_decode: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "addr_decode failed");
    $finish;
  end

endmodule
