// ECC encoder testbench

module tb_hf_ecc_enc;
  import hf_pkg::*;
  import hf_ecc_tb_pkg::*;

  localparam int unsigned Latency = 2;
  localparam int unsigned RandomItems = 6000;
  localparam int unsigned MaxReports = 10;

  typedef struct {
    int unsigned           due;
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] user;
    seq_t                  meta;
  } expect_t;

  logic                         clk;
  logic                         rst_n;
  logic                         in_valid;
  logic        [ HF_DATA_W-1:0] in_data;
  logic                         in_poison;
  hf_layout_t                   in_layout;
  logic        [   InjectW-1:0] in_inject;
  seq_t                         in_meta;
  logic                         out_valid;
  logic        [ HF_DATA_W-1:0] out_data;
  logic        [HF_CHECK_W-1:0] out_user;
  seq_t                         out_meta;

  vector_t                      vectors   [$];
  expect_t                      expected  [$];
  int unsigned                  cycle;
  int unsigned                  passed;
  int unsigned                  failed;
  int unsigned                  percent;
  seq_t                         next_meta;

  hf_ecc_enc #(
      .meta_t(seq_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .in_poison_i(in_poison),
      .in_layout_i(in_layout),
      .in_inject_i(in_inject),
      .in_meta_i  (in_meta),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .out_user_o (out_user),
      .out_meta_o (out_meta)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void report_fail(input string what);
    failed++;
    if (failed <= MaxReports) $display("ecc_enc: FAIL at cycle %0d: %s", cycle, what);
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
    else if (out_user !== item.user)
      report_fail($sformatf("user of item %0d: %h, expected %h", item.meta, out_user, item.user));
    else passed++;
  endfunction

  // Advance one cycle, check outputs and drive idle inputs with noise
  task automatic tick();
    @(negedge clk);
    cycle++;
    check_outputs();
    in_valid  = 1'b0;
    in_data   = random_data();
    in_poison = 1'($urandom());
    in_layout = hf_layout_t'($urandom());
    in_inject = {random_check(), random_data()};
    in_meta   = $urandom();
  endtask

  // Drive one line in the current cycle
  task automatic drive(input vector_t vector, input bit poison, input hf_layout_t layout,
                       input logic [InjectW-1:0] inject);
    expect_t item;
    logic [HF_CHECK_W-1:0] check;

    // Predict the bus from the vector file
    check = vector.user ^ vector.remainder;
    if (poison) check ^= HF_POISON_MARK;
    item.user = check;
    if (layout.mode == HF_LAYOUT_SPARED)
      item.user[GroupW+:GroupW] = code_group(vector.data, check, int'(layout.dev));
    item.user ^= inject[HF_DATA_W+:HF_CHECK_W];
    item.data = vector.data ^ inject[HF_DATA_W-1:0];
    item.due  = cycle + Latency;
    item.meta = next_meta;
    expected.push_back(item);

    in_valid  = 1'b1;
    in_data   = vector.data;
    in_poison = poison;
    in_layout = layout;
    in_inject = inject;
    in_meta   = next_meta;
    next_meta++;
  endtask

  // Drive one line after the idle cycles of the current valid pattern
  task automatic send(input vector_t vector, input bit poison, input hf_layout_t layout,
                      input logic [InjectW-1:0] inject);
    while (!draw_valid(percent)) tick();
    tick();
    drive(vector, poison, layout, inject);
  endtask

  // Send a random line from the vector file
  task automatic send_random();
    send(vectors[$urandom_range(vectors.size()-1)], 1'($urandom_range(3) == 0), random_layout(),
         ($urandom_range(2) == 0) ? random_inject() : '0);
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
    drive(vectors[0], 1'b0, '{mode: HF_LAYOUT_NORMAL, dev: '0}, '0);
  endtask

  initial begin
    string path;
    hf_layout_t layout;
    int unsigned lines;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ecc_vectors.txt";
    load_vectors(path, vectors);
    lines = vectors.size();
    $display("ecc_enc: %0d vectors from %s", lines, path);

    passed    = 0;
    failed    = 0;
    cycle     = 0;
    next_meta = 0;
    percent   = 100;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;

    // Encode every vector in the normal layout
    $display("ecc_enc: normal layout, back to back");
    layout = '{mode: HF_LAYOUT_NORMAL, dev: '0};
    foreach (vectors[index]) send(vectors[index], 1'b0, layout, '0);
    drain();

    $display("ecc_enc: poisoned lines, half rate");
    percent = 50;
    foreach (vectors[index]) send(vectors[index], 1'b1, layout, '0);
    drain();

    // Sweep the spared layout over every device
    $display("ecc_enc: spared layout, devices 0 to 9");
    percent = 100;
    for (int unsigned dev = 0; dev < HF_DEVICES; dev++) begin
      layout = '{mode: HF_LAYOUT_SPARED, dev: HF_DEV_W'(dev)};
      foreach (vectors[index]) begin
        if (index % HF_DEVICES == dev) send(vectors[index], 1'($urandom()), layout, '0);
      end
    end
    drain();

    // Mix layouts, poison, injection and valid patterns
    $display("ecc_enc: %0d random lines", RandomItems);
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
        $display("ecc_enc: reset in traffic");
        reset_pulse();
      end
      send_random();
      if (item % 1000 == 999)
        $display("ecc_enc: %0d lines, %0d passed, %0d failed", item + 1, passed, failed);
    end
    drain();

    if (failed != 0 || passed == 0) begin
      $display("ecc_enc: %0d passed, %0d failed", passed, failed);
      $fatal(1, "ecc_enc: test failed");
    end
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("ecc_enc: %0d passed, %0d failed", passed, failed);

endmodule
