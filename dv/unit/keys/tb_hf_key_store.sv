// Key store unit testbench

module tb_hf_key_store;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int KeyIds = Cfg.KeyIds;
  localparam int Slots = 1 << HF_EXT_SLOT_W;
  localparam int SweepCycles = Slots / 2;
  localparam int MaxInFlight = Cfg.RdCtx + Cfg.WrCtx;
  localparam int TrafficCycles = 20000;

  typedef logic [HF_AES_W-1:0] key_t;

  logic clk;
  logic rst_ni;

  logic key_wr_valid;
  hf_key_wr_t key_wr;
  logic ext_wr_valid;
  hf_ext_key_t ext_wr;
  logic ext_rd_valid;
  logic [HF_EXT_SLOT_W-1:0] ext_rd_slot;
  logic [HF_KEY_ID_W-1:0] ext_rd_id;
  logic tweak_rd_valid;
  logic [HF_KEY_ID_W-1:0] tweak_rd_id;
  key_t tweak_rd;
  logic enc_rd_valid;
  logic [HF_KEY_ID_W-1:0] enc_rd_id;
  key_t enc_rd;
  logic [HF_KEY_DEC_PORTS-1:0] dec_rd_valid;
  logic [HF_KEY_DEC_PORTS-1:0][HF_KEY_ID_W-1:0] dec_rd_id;
  logic [HF_KEY_DEC_PORTS-1:0][HF_AES_W-1:0] dec_rd;
  logic issue_valid;
  logic [HF_KEY_ID_W-1:0] issue_id;
  logic [HF_KEY_RETIRE_PORTS-1:0] retire_valid;
  logic [HF_KEY_RETIRE_PORTS-1:0][HF_KEY_ID_W-1:0] retire_id;
  logic [KeyIds-1:0] busy;
  logic ready;

  hf_key_store #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .key_wr_valid_i      (key_wr_valid),
      .key_wr_i            (key_wr),
      .ext_wr_valid_i      (ext_wr_valid),
      .ext_wr_i            (ext_wr),
      .ext_rd_valid_i      (ext_rd_valid),
      .ext_rd_slot_i       (ext_rd_slot),
      .ext_rd_id_o         (ext_rd_id),
      .tweak_key_rd_valid_i(tweak_rd_valid),
      .tweak_key_rd_id_i   (tweak_rd_id),
      .tweak_key_rd_o      (tweak_rd),
      .enc_key_rd_valid_i  (enc_rd_valid),
      .enc_key_rd_id_i     (enc_rd_id),
      .enc_key_rd_o        (enc_rd),
      .dec_key_rd_valid_i  (dec_rd_valid),
      .dec_key_rd_id_i     (dec_rd_id),
      .dec_key_rd_o        (dec_rd),
      .issue_valid_i       (issue_valid),
      .issue_id_i          (issue_id),
      .retire_valid_i      (retire_valid),
      .retire_id_i         (retire_id),
      .busy_o              (busy),
      .ready_o             (ready)
  );

  // Model state
  key_t model_k1[KeyIds];
  key_t model_k2[KeyIds];
  key_t model_dec[KeyIds];
  bit model_written[KeyIds];
  int model_count[KeyIds];
  logic [HF_KEY_ID_W-1:0] model_slot[Slots];
  int frozen;

  // Reads due in the next cycle
  bit due_ext;
  logic [HF_KEY_ID_W-1:0] due_ext_id;
  bit due_tweak;
  key_t due_tweak_key;
  bit due_enc;
  key_t due_enc_key;
  bit [HF_KEY_DEC_PORTS-1:0] due_dec;
  key_t due_dec_key[HF_KEY_DEC_PORTS];

  int passed = 0;
  int failed = 0;
  int printed = 0;
  longint cycle = 0;
  int key_writes = 0;
  int issues = 0;
  int retires = 0;
  int ext_reads = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  function automatic void fail(string msg);
    failed++;
    if (printed < 30) $display("[%0d] ERROR %s", cycle, msg);
    printed++;
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  function automatic key_t random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int random_id();
    return 1 + int'($urandom_range(KeyIds - 2));
  endfunction

  // Drive every input idle
  function automatic void idle_inputs();
    key_wr_valid = 1'b0;
    key_wr = '0;
    ext_wr_valid = 1'b0;
    ext_wr = '0;
    ext_rd_valid = 1'b0;
    ext_rd_slot = '0;
    tweak_rd_valid = 1'b0;
    tweak_rd_id = '0;
    enc_rd_valid = 1'b0;
    enc_rd_id = '0;
    dec_rd_valid = '0;
    dec_rd_id = '0;
    issue_valid = 1'b0;
    issue_id = '0;
    retire_valid = '0;
    retire_id = '0;
  endfunction

  // Compare the reads of the last cycle and the busy bits
  function automatic void check_outputs();
    if (due_ext) begin
      check(ext_rd_id === due_ext_id, $sformatf(
            "ext_rd_id_o %0d, expected %0d", ext_rd_id, due_ext_id));
      ext_reads++;
    end
    if (due_tweak) begin
      check(tweak_rd === due_tweak_key, $sformatf(
            "tweak_key_rd_o %032h, expected %032h", tweak_rd, due_tweak_key));
    end
    if (due_enc) begin
      check(enc_rd === due_enc_key, $sformatf(
            "enc_key_rd_o %032h, expected %032h", enc_rd, due_enc_key));
    end
    for (int p = 0; p < HF_KEY_DEC_PORTS; p++) begin
      if (due_dec[p]) begin
        check(dec_rd[p] === due_dec_key[p], $sformatf(
              "dec_key_rd_o[%0d] %032h, expected %032h", p, dec_rd[p], due_dec_key[p]));
      end
    end
    for (int k = 0; k < KeyIds; k++) begin
      if (busy[k] !== (model_count[k] != 0)) begin
        fail($sformatf("busy_o[%0d] %b with %0d in flight", k, busy[k], model_count[k]));
      end
    end
    passed++;
    due_ext   = 1'b0;
    due_tweak = 1'b0;
    due_enc   = 1'b0;
    due_dec   = '0;
  endfunction

  // Pick a written key ID, or 0 when none is
  function automatic int written_id();
    int id;
    for (int tries = 0; tries < 8; tries++) begin
      id = random_id();
      if (model_written[id]) return id;
    end
    return 0;
  endfunction

  // One cycle of random traffic, the model updated as the store will be
  task automatic traffic_cycle(int write_percent);
    int id;
    int remaining[KeyIds];
    @(negedge clk);
    check_outputs();
    idle_inputs();

    // Read keys of written key IDs on every port
    id = written_id();
    if (id != 0 && $urandom_range(99) < 60) begin
      tweak_rd_valid = 1'b1;
      tweak_rd_id = HF_KEY_ID_W'(id);
      due_tweak = 1'b1;
      due_tweak_key = model_k2[id];
    end
    id = written_id();
    if (id != 0 && $urandom_range(99) < 60) begin
      enc_rd_valid = 1'b1;
      enc_rd_id = HF_KEY_ID_W'(id);
      due_enc = 1'b1;
      due_enc_key = model_k1[id];
    end
    for (int p = 0; p < HF_KEY_DEC_PORTS; p++) begin
      id = written_id();
      if (id != 0 && $urandom_range(99) < 60) begin
        dec_rd_valid[p] = 1'b1;
        dec_rd_id[p] = HF_KEY_ID_W'(id);
        due_dec[p] = 1'b1;
        due_dec_key[p] = model_dec[id];
      end
    end

    // Look up and write extent key IDs
    if ($urandom_range(99) < 50) begin
      ext_rd_valid = 1'b1;
      ext_rd_slot = HF_EXT_SLOT_W'($urandom_range(Slots - 1));
      due_ext = 1'b1;
      due_ext_id = model_slot[ext_rd_slot];
    end
    if ($urandom_range(99) < 30) begin
      ext_wr_valid = 1'b1;
      ext_wr.slot = HF_EXT_SLOT_W'($urandom_range(Slots - 1));
      ext_wr.id = ($urandom_range(3) == 0) ? '0 : HF_KEY_ID_W'(random_id());
    end

    // Retire from the counts before this cycle, then issue
    for (int k = 0; k < KeyIds; k++) remaining[k] = model_count[k];
    for (int p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin
      id = (p == 0 && frozen != 0) ? frozen : random_id();
      if ($urandom_range(99) < 45 && remaining[id] > 0) begin
        retire_valid[p] = 1'b1;
        retire_id[p] = HF_KEY_ID_W'(id);
        remaining[id]--;
      end
    end
    id = ($urandom_range(3) == 0) ? 1 + int'($urandom_range(3)) : random_id();
    if ($urandom_range(99) < 70 && id != frozen && model_count[id] < MaxInFlight) begin
      issue_valid = 1'b1;
      issue_id = HF_KEY_ID_W'(id);
    end

    // Write the frozen key ID once it has drained, or freeze another
    if (frozen != 0 && model_count[frozen] == 0) begin
      key_wr_valid = 1'b1;
      key_wr.id = HF_KEY_ID_W'(frozen);
      key_wr.k1 = random_key();
      key_wr.k2 = random_key();
      key_wr.dec_key = random_key();
      frozen = 0;
    end else if (frozen == 0 && $urandom_range(99) < write_percent) begin
      frozen = random_id();
    end

    // Apply this cycle's writes and counts to the model
    if (key_wr_valid) begin
      model_k1[key_wr.id] = key_wr.k1;
      model_k2[key_wr.id] = key_wr.k2;
      model_dec[key_wr.id] = key_wr.dec_key;
      model_written[key_wr.id] = 1'b1;
      key_writes++;
    end
    if (ext_wr_valid) model_slot[ext_wr.slot] = ext_wr.id;
    for (int p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin
      if (retire_valid[p]) begin
        model_count[retire_id[p]]--;
        retires++;
      end
    end
    if (issue_valid) begin
      model_count[issue_id]++;
      issues++;
    end
  endtask

  // Reset the store and the model, and check the sweep and the first lookup
  task automatic reset_and_sweep(string name);
    int sweep;
    @(negedge clk);
    idle_inputs();
    rst_ni = 1'b0;
    due_ext = 1'b0;
    due_tweak = 1'b0;
    due_enc = 1'b0;
    due_dec = '0;
    frozen = 0;
    for (int k = 0; k < KeyIds; k++) begin
      model_count[k]   = 0;
      model_written[k] = 1'b0;
    end
    for (int s = 0; s < Slots; s++) model_slot[s] = '0;
    repeat (3) @(negedge clk);
    check(ready === 1'b0, $sformatf("%s: ready_o during reset", name));
    check(busy === '0, $sformatf("%s: busy_o during reset", name));
    rst_ni = 1'b1;

    // Count the sweep cycles
    sweep  = 0;
    while (ready !== 1'b1 && sweep < 4 * SweepCycles) begin
      @(negedge clk);
      sweep++;
    end
    check(sweep == SweepCycles, $sformatf(
          "%s: ready_o after %0d cycles, expected %0d", name, sweep, SweepCycles));
    check(busy === '0, $sformatf("%s: busy_o after reset", name));
    $display("[%0d] %s: swept in %0d cycles", cycle, name, sweep);

    // Look up a slot in the first cycle after the sweep
    ext_rd_valid = 1'b1;
    ext_rd_slot = HF_EXT_SLOT_W'($urandom_range(Slots - 1));
    due_ext = 1'b1;
    due_ext_id = '0;
  endtask

  // Read back every slot
  task automatic read_all_slots(string name);
    int start_failed = failed;
    for (int s = 0; s < Slots; s++) begin
      @(negedge clk);
      check_outputs();
      idle_inputs();
      ext_rd_valid = 1'b1;
      ext_rd_slot = HF_EXT_SLOT_W'(s);
      due_ext = 1'b1;
      due_ext_id = model_slot[s];
    end
    @(negedge clk);
    check_outputs();
    idle_inputs();
    $display("[%0d] %s: %0d slots read, %0d failures", cycle, name, Slots, failed - start_failed);
  endtask

  // Retire everything in flight and read every written key on every port
  task automatic drain_and_read_keys(string name);
    int start_failed = failed;
    bit pending;
    do begin
      @(negedge clk);
      check_outputs();
      idle_inputs();
      pending = 1'b0;
      for (int p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin
        for (int k = 1; k < KeyIds; k++) begin
          if (!retire_valid[p] && model_count[k] > 0) begin
            retire_valid[p] = 1'b1;
            retire_id[p] = HF_KEY_ID_W'(k);
            model_count[k]--;
            retires++;
          end
        end
      end
      for (int k = 1; k < KeyIds; k++) pending |= model_count[k] != 0;
    end while (pending);
    for (int k = 1; k < KeyIds; k++) begin
      if (model_written[k]) begin
        @(negedge clk);
        check_outputs();
        idle_inputs();
        tweak_rd_valid = 1'b1;
        tweak_rd_id = HF_KEY_ID_W'(k);
        due_tweak = 1'b1;
        due_tweak_key = model_k2[k];
        enc_rd_valid = 1'b1;
        enc_rd_id = HF_KEY_ID_W'(k);
        due_enc = 1'b1;
        due_enc_key = model_k1[k];
        for (int p = 0; p < HF_KEY_DEC_PORTS; p++) begin
          dec_rd_valid[p] = 1'b1;
          dec_rd_id[p] = HF_KEY_ID_W'(k);
          due_dec[p] = 1'b1;
          due_dec_key[p] = model_dec[k];
        end
      end
    end
    @(negedge clk);
    check_outputs();
    idle_inputs();
    check(busy === '0, $sformatf("%s: busy_o after the drain", name));
    $display("[%0d] %s: drained and read back, %0d failures", cycle, name, failed - start_failed);
  endtask

  // Write every key ID once, then read each on every port
  task automatic load_all_keys(string name);
    int start_failed = failed;
    for (int k = 1; k < KeyIds; k++) begin
      @(negedge clk);
      check_outputs();
      idle_inputs();
      key_wr_valid = 1'b1;
      key_wr.id = HF_KEY_ID_W'(k);
      key_wr.k1 = random_key();
      key_wr.k2 = random_key();
      key_wr.dec_key = random_key();
      model_k1[k] = key_wr.k1;
      model_k2[k] = key_wr.k2;
      model_dec[k] = key_wr.dec_key;
      model_written[k] = 1'b1;
      key_writes++;
    end
    drain_and_read_keys(name);
    $display("[%0d] %s: %0d key IDs written, %0d failures", cycle, name, KeyIds - 1,
             failed - start_failed);
  endtask

  task automatic run_traffic(string name, int cycles, int write_percent);
    int start_failed = failed;
    int start_issues = issues;
    for (int c = 0; c < cycles; c++) begin
      traffic_cycle(write_percent);
      if (c % 5000 == 4999) begin
        $display("[%0d] %s: %0d cycles, %0d issued, %0d retired, %0d key writes", cycle, name,
                 c + 1, issues, retires, key_writes);
      end
    end
    check(issues > start_issues, $sformatf("%s: commands issued", name));
    $display("[%0d] %s: done, %0d failures", cycle, name, failed - start_failed);
  endtask

  // Fill one key ID to the limit of contexts in flight, then drain it
  task automatic fill_one(string name, int id);
    int start_failed = failed;
    for (int c = 0; c < MaxInFlight; c++) begin
      @(negedge clk);
      check_outputs();
      idle_inputs();
      issue_valid = 1'b1;
      issue_id = HF_KEY_ID_W'(id);
      model_count[id]++;
      issues++;
    end
    @(negedge clk);
    check_outputs();
    idle_inputs();
    check(busy[id] === 1'b1, $sformatf("%s: busy_o[%0d] at the limit", name, id));
    drain_and_read_keys(name);
    $display("[%0d] %s: %0d in flight on key ID %0d, %0d failures", cycle, name, MaxInFlight, id,
             failed - start_failed);
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_hf_key_store: seed %0d", seed);
    idle_inputs();
    rst_ni = 1'b0;
    repeat (4) @(negedge clk);

    reset_and_sweep("reset");
    read_all_slots("sweep read-back");
    load_all_keys("key load");
    run_traffic("traffic", TrafficCycles, 5);
    drain_and_read_keys("drain");
    read_all_slots("slot read-back");
    fill_one("limit", KeyIds - 1);

    // Reset in mid-traffic, then run again
    run_traffic("before reset", 3000, 5);
    $display("[%0d] reset in mid-traffic", cycle);
    reset_and_sweep("mid-traffic reset");
    read_all_slots("sweep read-back after reset");
    load_all_keys("key load after reset");
    run_traffic("after reset", 5000, 10);
    drain_and_read_keys("final drain");
    read_all_slots("final slot read-back");

    check(key_writes > 2 * KeyIds, "key writes during traffic");
    $display("key_store: %0d issued, %0d retired, %0d key writes, %0d lookups", issues, retires,
             key_writes, ext_reads);
    $display("key_store: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 200000);
    fail("watchdog");
    $display("key_store: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
