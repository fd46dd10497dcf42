// ECC fast check testbench

module tb_hf_ecc_check;
  import hf_pkg::*;
  import hf_ecc_tb_pkg::*;

  localparam int unsigned Latency = 2;
  localparam int unsigned RandomItems = 6000;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned Verdicts = 4;

  typedef struct {
    int unsigned           due;
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] check;
    logic [HF_CHECK_W-1:0] remainder;
    logic [HF_CHECK_W-1:0] mask;
    hf_chk_e               chk;
    seq_t                  meta;
  } expect_t;

  logic                         clk;
  logic                         rst_n;
  logic                         in_valid;
  logic        [ HF_DATA_W-1:0] in_data;
  logic        [HF_CHECK_W-1:0] in_user;
  logic        [           1:0] in_resp;
  hf_layout_t                   in_layout;
  seq_t                         in_meta;
  logic                         out_valid;
  logic        [ HF_DATA_W-1:0] out_data;
  logic        [HF_CHECK_W-1:0] out_check;
  logic        [HF_CHECK_W-1:0] out_remainder;
  hf_chk_e                      out_chk;
  seq_t                         out_meta;

  vector_t                      vectors       [       $];
  expect_t                      expected      [       $];
  int unsigned                  cycle;
  int unsigned                  passed;
  int unsigned                  failed;
  int unsigned                  percent;
  int unsigned                  verdict_count [Verdicts];
  seq_t                         next_meta;

  hf_ecc_check #(
      .meta_t(seq_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_data_i      (in_data),
      .in_user_i      (in_user),
      .in_resp_i      (in_resp),
      .in_layout_i    (in_layout),
      .in_meta_i      (in_meta),
      .out_valid_o    (out_valid),
      .out_data_o     (out_data),
      .out_check_o    (out_check),
      .out_remainder_o(out_remainder),
      .out_chk_o      (out_chk),
      .out_meta_o     (out_meta)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void report_fail(input string what);
    failed++;
    if (failed <= MaxReports) $display("ecc_check: FAIL at cycle %0d: %s", cycle, what);
  endfunction

  // Compare one output beat against the oldest expectation
  function automatic void check_outputs();
    expect_t item;
    if (out_valid !== 1'b1) begin
      if (out_valid !== 1'b0) report_fail("out_valid unknown");
      if (expected.size() != 0 && expected[0].due <= cycle) begin
        item = expected.pop_front();
        report_fail($sformatf("missing output for item %0d", item.meta));
      end
      return;
    end
    if (expected.size() == 0) begin
      report_fail("output with nothing expected");
      return;
    end
    item = expected.pop_front();
    if (item.due != cycle) report_fail($sformatf("item %0d due %0d", item.meta, item.due));
    else if (out_meta !== item.meta)
      report_fail($sformatf("meta %0d, expected %0d", out_meta, item.meta));
    else if (out_data !== item.data) report_fail($sformatf("data of item %0d", item.meta));
    else if ((out_check & item.mask) !== (item.check & item.mask))
      report_fail($sformatf("check bytes of item %0d", item.meta));
    else if ((out_remainder & item.mask) !== item.remainder)
      report_fail($sformatf(
                  "remainder of item %0d: %h, expected %h", item.meta, out_remainder, item.remainder
                  ));
    else if (out_chk !== item.chk)
      report_fail($sformatf(
                  "verdict of item %0d: %s, expected %s", item.meta, out_chk.name(), item.chk.name()
                  ));
    else passed++;
  endfunction

  // Advance one cycle, check outputs and drive idle inputs with noise
  task automatic tick();
    @(negedge clk);
    cycle++;
    check_outputs();
    in_valid  = 1'b0;
    in_data   = random_data();
    in_user   = random_check();
    in_resp   = 2'($urandom());
    in_layout = hf_layout_t'($urandom());
    in_meta   = $urandom();
  endtask

  // Drive one received line in the current cycle
  task automatic drive(input vector_t vector, input hf_layout_t layout, input logic [1:0] resp);
    expect_t item;
    int unsigned dev;
    logic [HF_DATA_W-1:0] data;
    logic [HF_CHECK_W-1:0] user;
    logic [HF_CHECK_W-1:0] poison;

    // Store the line as the layout places it, with noise on the unused device
    data = vector.data;
    user = vector.user;
    item.mask = '1;
    if (layout.mode == HF_LAYOUT_SPARED) begin
      dev = int'(layout.dev);
      user[GroupW+:GroupW] = code_group(vector.data, vector.user, dev);
      if (dev < DataGroups) data[dev*GroupW+:GroupW] = {$urandom(), $urandom()};
      else user[(dev-DataGroups)*GroupW+:GroupW] = {$urandom(), $urandom()};
      item.mask[HF_CHECK_W-1:GroupW] = '0;
    end

    // Predict the verdict from the vector file
    item.data      = vector.data;
    item.check     = vector.user;
    item.remainder = vector.remainder & item.mask;
    poison         = HF_POISON_MARK & item.mask;
    if (resp != HF_AXI_OKAY) item.chk = HF_CHK_AXI_ERR;
    else if (item.remainder == '0) item.chk = HF_CHK_CLEAN;
    else if (item.remainder == poison) item.chk = HF_CHK_POISON;
    else item.chk = HF_CHK_CORRECT;
    verdict_count[item.chk]++;
    item.due  = cycle + Latency;
    item.meta = next_meta;
    expected.push_back(item);

    in_valid  = 1'b1;
    in_data   = data;
    in_user   = user;
    in_resp   = resp;
    in_layout = layout;
    in_meta   = next_meta;
    next_meta++;
  endtask

  // Drive one line after the idle cycles of the current valid pattern
  task automatic send(input vector_t vector, input hf_layout_t layout, input logic [1:0] resp);
    while (!draw_valid(percent)) tick();
    tick();
    drive(vector, layout, resp);
  endtask

  // Send a random line, now and then with an error response
  task automatic send_random();
    send(vectors[$urandom_range(vectors.size()-1)], random_layout(), ($urandom_range(9
         ) == 0) ? 2'($urandom_range(1, 3)) : HF_AXI_OKAY);
  endtask

  task automatic drain();
    repeat (Latency + 2) tick();
    if (expected.size() != 0) report_fail($sformatf("%0d items never left", expected.size()));
    expected.delete();
  endtask

  // Pulse reset with lines in flight, then send in the first cycle after it
  task automatic reset_pulse();
    tick();
    rst_n = 1'b0;
    expected.delete();
    #1;
    if (out_valid !== 1'b0) report_fail("out_valid held through reset");
    repeat (3) begin
      tick();
      in_valid = 1'($urandom());
    end
    tick();
    rst_n = 1'b1;
    drive(vectors[0], '{mode: HF_LAYOUT_NORMAL, dev: '0}, HF_AXI_OKAY);
  endtask

  initial begin
    string path;
    hf_layout_t layout;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ecc_vectors.txt";
    load_vectors(path, vectors);
    $display("ecc_check: %0d vectors from %s", vectors.size(), path);

    passed    = 0;
    failed    = 0;
    cycle     = 0;
    next_meta = 0;
    percent   = 100;
    foreach (verdict_count[verdict]) verdict_count[verdict] = 0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;

    // Check every vector in the normal and degraded layouts
    $display("ecc_check: normal layout, back to back");
    layout = '{mode: HF_LAYOUT_NORMAL, dev: '0};
    foreach (vectors[index]) send(vectors[index], layout, HF_AXI_OKAY);
    drain();

    $display("ecc_check: degraded layout, half rate");
    percent = 50;
    foreach (vectors[index]) begin
      layout = '{mode: HF_LAYOUT_DEGRADED, dev: HF_DEV_W'(index % HF_DEVICES)};
      send(vectors[index], layout, HF_AXI_OKAY);
    end
    drain();

    // Sweep the spared layout over every device and vector
    percent = 100;
    for (int unsigned dev = 0; dev < HF_DEVICES; dev++) begin
      $display("ecc_check: spared layout, device %0d", dev);
      layout = '{mode: HF_LAYOUT_SPARED, dev: HF_DEV_W'(dev)};
      foreach (vectors[index]) send(vectors[index], layout, HF_AXI_OKAY);
    end
    drain();

    $display("ecc_check: error responses");
    for (int unsigned resp = 1; resp < 4; resp++) begin
      foreach (vectors[index]) begin
        if (index % 8 == 0) send(vectors[index], random_layout(), 2'(resp));
      end
    end
    drain();

    // Mix layouts, responses and valid patterns
    $display("ecc_check: %0d random lines", RandomItems);
    for (int unsigned item = 0; item < RandomItems; item++) begin
      if (item % 500 == 0) begin
        case ((item / 500) % 5)
          0: percent = 100;
          1: percent = 70;
          2: percent = 30;
          3: percent = 5;
          default: percent = 90;
        endcase
      end
      if (item == RandomItems / 2) begin
        $display("ecc_check: reset in traffic");
        reset_pulse();
      end
      send_random();
      if (item % 1000 == 999)
        $display("ecc_check: %0d lines, %0d passed, %0d failed", item + 1, passed, failed);
    end
    drain();

    // Require every verdict at least once
    for (int unsigned verdict = 0; verdict < Verdicts; verdict++) begin
      $display("ecc_check: %0d lines expected %s", verdict_count[verdict], hf_chk_e'(verdict));
      if (verdict_count[verdict] == 0) report_fail("a verdict was never exercised");
    end

    if (failed != 0 || passed == 0) begin
      $display("ecc_check: %0d passed, %0d failed", passed, failed);
      $fatal(1, "ecc_check: test failed");
    end
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("ecc_check: %0d passed, %0d failed", passed, failed);

endmodule
