// Key manager unit testbench

module tb_hf_key_mgr;
  import hf_pkg::*;

  // Six hosts, so that an owner field can name a host at or above NumHosts
  function automatic hf_cfg_t six_host_cfg();
    hf_cfg_t cfg;
    cfg = HF_CFG_DEFAULT;
    cfg.NumHosts = 6;
    return cfg;
  endfunction

  localparam hf_cfg_t Cfg = six_host_cfg();
  localparam int KeyIds = Cfg.KeyIds;
  localparam int NumHosts = Cfg.NumHosts;
  localparam int StageWords = 2 * HF_KEY_DATA_WORDS;
  localparam int CommandLimit = 400;
  localparam int RandomCommands = 600;

  typedef logic [HF_AES_W-1:0] key_t;

  import "DPI-C" function void hf_model_aes_last_key(
    input  bit [127:0] key,
    output bit [127:0] last
  );

  typedef struct {
    int unsigned id;
    key_t k1;
    key_t k2;
    key_t dec_key;
  } key_write_t;

  logic clk;
  logic rst_ni;

  logic stage_wr_valid;
  logic [2:0] stage_wr_index;
  logic [HF_APB_DATA_W-1:0] stage_wr_data;
  logic cmd_valid;
  hf_key_cmd_t cmd;
  logic path_busy;
  logic busy;
  hf_key_status_t status;
  logic event_valid;
  hf_event_t event_out;
  logic ext_inc_valid;
  logic [HF_KEY_ID_W-1:0] ext_inc_id;
  logic ext_dec_valid;
  logic [HF_KEY_ID_W-1:0] ext_dec_id;
  logic [KeyIds-1:0] key_busy;
  logic key_wr_valid;
  hf_key_wr_t key_wr;
  hf_key_info_t [KeyIds-1:0] info;
  logic [KeyIds-1:0] key_valid;
  logic [KeyIds-1:0][HF_HOST_W-1:0] key_owner;

  hf_key_mgr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .stage_wr_valid_i(stage_wr_valid),
      .stage_wr_index_i(stage_wr_index),
      .stage_wr_data_i (stage_wr_data),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .path_busy_i     (path_busy),
      .busy_o          (busy),
      .status_o        (status),
      .event_valid_o   (event_valid),
      .event_o         (event_out),
      .ext_inc_valid_i (ext_inc_valid),
      .ext_inc_id_i    (ext_inc_id),
      .ext_dec_valid_i (ext_dec_valid),
      .ext_dec_id_i    (ext_dec_id),
      .key_busy_i      (key_busy),
      .key_wr_valid_o  (key_wr_valid),
      .key_wr_o        (key_wr),
      .info_o          (info),
      .key_valid_o     (key_valid),
      .key_owner_o     (key_owner)
  );

  // Model state from the specification
  bit model_valid[KeyIds];
  int model_owner[KeyIds];
  int model_extents[KeyIds];
  logic [StageWords-1:0][HF_APB_DATA_W-1:0] model_stage;
  bit model_running;
  hf_key_status_t model_status;
  hf_event_t expected_events[$];
  key_write_t expected_writes[$];
  int busy_hold[KeyIds];
  longint busy_last[KeyIds];

  // Outcome of the running command
  hf_key_cmd_t run_cmd;
  key_t run_k1;
  key_t run_k2;

  int passed = 0;
  int failed = 0;
  int printed = 0;
  longint cycle = 0;
  int why_seen[8];
  int loads_done = 0;
  int erases_done = 0;
  int waits_seen = 0;
  int done_cycles = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string msg);
    failed++;
    if (printed < 30) $display("[%0d] ERROR %s", cycle, msg);
    printed++;
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  function automatic key_t model_last_key(key_t key);
    bit [127:0] last;
    hf_model_aes_last_key(key, last);
    return last;
  endfunction

  function automatic hf_event_t key_event(int id, hf_key_op_e op, hf_key_why_e why,
                                          logic [HF_MAX_HOSTS-1:0] hosts);
    hf_event_t ev;
    ev = '0;
    ev.kind = HF_EV_KEY_CMD;
    ev.hosts = hosts;
    ev.info[5:0] = HF_KEY_ID_W'(id);
    ev.info[8] = op;
    ev.info[14:12] = why;
    return ev;
  endfunction

  // Compare events and copy writes at every edge
  always @(posedge clk) begin
    if (rst_ni) begin
      if (event_valid) begin
        if (expected_events.size() == 0) begin
          fail($sformatf("unexpected event %h", event_out));
        end else begin
          check(event_out == expected_events[0], $sformatf(
                "event %h, expected %h", event_out, expected_events[0]));
          void'(expected_events.pop_front());
        end
      end
      if (key_wr_valid) begin
        if (expected_writes.size() == 0) begin
          fail($sformatf("unexpected key write to key ID %0d", key_wr.id));
        end else begin
          check(
              key_wr.id == expected_writes[0].id && key_wr.k1 == expected_writes[0].k1 &&
                key_wr.k2 == expected_writes[0].k2 &&
                key_wr.dec_key == expected_writes[0].dec_key,
              $sformatf(
              "key write id %0d k1 %032h k2 %032h dec %032h, expected id %0d k1 %032h k2 %032h dec %032h",
              key_wr.id,
              key_wr.k1,
              key_wr.k2,
              key_wr.dec_key,
              expected_writes[0].id,
              expected_writes[0].k1,
              expected_writes[0].k2,
              expected_writes[0].dec_key
              ));
          void'(expected_writes.pop_front());
        end
        check(busy_last[key_wr.id] < cycle - 1, $sformatf(
              "key write to key ID %0d with its busy bit set in the cycle before", key_wr.id));
        check(model_extents[key_wr.id] == 0, $sformatf(
              "key write to key ID %0d held by %0d extents", key_wr.id, model_extents[key_wr.id]));
      end
    end
    cycle++;
  end

  function automatic void idle_inputs();
    stage_wr_valid = 1'b0;
    stage_wr_index = '0;
    stage_wr_data = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    ext_inc_valid = 1'b0;
    ext_inc_id = '0;
    ext_dec_valid = 1'b0;
    ext_dec_id = '0;
  endfunction

  // Step the subchannel busy bits, which hold for a while after they are raised
  function automatic void step_busy();
    for (int k = 0; k < KeyIds; k++) begin
      if (busy_hold[k] > 0) busy_hold[k]--;
      key_busy[k] = busy_hold[k] > 0;
      if (key_busy[k]) busy_last[k] = cycle;
    end
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    idle_inputs();
    step_busy();
  endtask

  // Check the state per key ID against the model
  function automatic void check_state(string name);
    bit ok = 1'b1;
    for (int k = 0; k < KeyIds; k++) begin
      if (info[k].valid !== model_valid[k] || key_valid[k] !== model_valid[k] ||
          32'(info[k].owner) != model_owner[k] || 32'(key_owner[k]) != model_owner[k] ||
          32'(info[k].extents) != model_extents[k]) begin
        if (ok) begin
          fail($sformatf(
               "%s: key ID %0d valid %b owner %0d extents %0d, expected %b %0d %0d",
               name,
               k,
               info[k].valid,
               info[k].owner,
               info[k].extents,
               model_valid[k],
               model_owner[k],
               model_extents[k]
               ));
        end
        ok = 1'b0;
      end
    end
    if (ok) passed++;
    check(status == model_status, $sformatf("%s: status %b, expected %b", name, status, model_status
          ));
  endfunction

  task automatic stage_write(int index, logic [HF_APB_DATA_W-1:0] data);
    next_cycle();
    stage_wr_valid = 1'b1;
    stage_wr_index = 3'(index);
    stage_wr_data = data;
    model_stage[index] = data;
  endtask

  task automatic stage_keys(key_t k1, key_t k2);
    for (int i = 0; i < HF_KEY_DATA_WORDS; i++) begin
      stage_write(i, k1[32*i+:32]);
      stage_write(HF_KEY_DATA_WORDS + i, k2[32*i+:32]);
    end
  endtask

  // Commit a command in the next cycle and predict its outcome from the model
  task automatic commit(hf_key_op_e op, int id, int owner);
    hf_key_why_e why;
    next_cycle();
    cmd_valid = 1'b1;
    cmd.op = op;
    cmd.id = HF_KEY_ID_W'(id);
    cmd.owner = HF_HOST_W'(owner);

    if (path_busy || model_running) why = HF_KEY_WHY_BUSY;
    else if (id == 0) why = HF_KEY_WHY_ZERO;
    else if (model_extents[id] != 0) why = HF_KEY_WHY_IN_USE;
    else if (op == HF_KEY_LOAD && owner >= NumHosts) why = HF_KEY_WHY_OWNER;
    else why = HF_KEY_WHY_DONE;

    if (why == HF_KEY_WHY_DONE) begin
      model_running = 1'b1;
      run_cmd = cmd;
      run_k1 = model_stage[HF_KEY_DATA_WORDS-1:0];
      run_k2 = model_stage[StageWords-1:HF_KEY_DATA_WORDS];
      model_status = '0;
      model_status.busy = 1'b1;
      if (op == HF_KEY_LOAD) begin
        expected_writes.push_back('{id, run_k1, run_k2, model_last_key(run_k1)});
      end else begin
        expected_writes.push_back('{id, '0, '0, '0});
      end
    end else begin
      expected_events.push_back(key_event(id, op, why, '0));
      model_status.error = 1'b1;
      model_status.why   = why;
      if (why != HF_KEY_WHY_BUSY) begin
        model_status.busy = 1'b0;
        model_status.done = 1'b1;
      end
    end
    why_seen[why]++;
    model_stage = '0;
  endtask

  // Wait for the running command to end and apply it to the model
  task automatic finish(string name);
    int waited = 0;
    next_cycle();
    while (!(status.done && !status.busy) && waited < CommandLimit) begin
      next_cycle();
      waited++;
    end
    done_cycles = waited + 1;
    check(waited < CommandLimit, $sformatf("%s: command still busy after %0d cycles", name, waited
          ));
    model_running = 1'b0;
    model_status.busy = 1'b0;
    model_status.done = 1'b1;
    if (run_cmd.op == HF_KEY_LOAD) begin
      model_valid[run_cmd.id] = 1'b1;
      model_owner[run_cmd.id] = int'(run_cmd.owner);
      expected_events.push_back(
          key_event(run_cmd.id, run_cmd.op, HF_KEY_WHY_DONE, HF_MAX_HOSTS'(1) << run_cmd.owner));
      loads_done++;
    end else begin
      model_valid[run_cmd.id] = 1'b0;
      model_owner[run_cmd.id] = 0;
      expected_events.push_back(key_event(run_cmd.id, run_cmd.op, HF_KEY_WHY_DONE, '0));
      erases_done++;
    end
    next_cycle();
    next_cycle();
    check(expected_events.size() == 0 && expected_writes.size() == 0, $sformatf(
          "%s: %0d events and %0d key writes missing",
          name,
          expected_events.size(),
          expected_writes.size()
          ));
    check_state(name);
  endtask

  // Wait a few cycles after a refusal and check that nothing is pending
  task automatic settle(string name);
    repeat (3) next_cycle();
    check(expected_events.size() == 0 && expected_writes.size() == 0, $sformatf(
          "%s: %0d events and %0d key writes missing",
          name,
          expected_events.size(),
          expected_writes.size()
          ));
    check_state(name);
  endtask

  // Count the cycles from a commit to done with no busy bit set
  task automatic timed_command(string name, hf_key_op_e op, int id, int owner, int expected);
    commit(op, id, owner);
    finish(name);
    check(done_cycles == expected, $sformatf(
          "%s: done %0d cycles after the commit, expected %0d", name, done_cycles, expected));
  endtask

  task automatic load_key(string name, int id, int owner, key_t k1, key_t k2);
    stage_keys(k1, k2);
    commit(HF_KEY_LOAD, id, owner);
    finish(name);
  endtask

  // Give out or release extents of a key ID
  task automatic extent_inc(int id);
    next_cycle();
    ext_inc_valid = 1'b1;
    ext_inc_id = HF_KEY_ID_W'(id);
    model_extents[id]++;
  endtask

  task automatic extent_dec(int id);
    next_cycle();
    ext_dec_valid = 1'b1;
    ext_dec_id = HF_KEY_ID_W'(id);
    model_extents[id]--;
  endtask

  function automatic key_t random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int random_id();
    return 1 + int'($urandom_range(KeyIds - 2));
  endfunction

  task automatic reset_block(string name);
    next_cycle();
    rst_ni = 1'b0;
    expected_events.delete();
    expected_writes.delete();
    for (int k = 0; k < KeyIds; k++) begin
      model_valid[k] = 1'b0;
      model_owner[k] = 0;
      model_extents[k] = 0;
      busy_hold[k] = 0;
      busy_last[k] = -10;
    end
    model_stage = '0;
    model_running = 1'b0;
    model_status = '0;
    path_busy = 1'b0;
    repeat (3) next_cycle();
    check(key_wr_valid === 1'b0 && event_valid === 1'b0 && busy === 1'b0, $sformatf(
          "%s: outputs idle during reset", name));
    rst_ni = 1'b1;
    check_state(name);
  endtask

  // Directed cases
  task automatic directed();
    key_t k1;
    key_t k2;

    // FIPS 197 appendix A.1 key, so the first derivation is a known one too
    k1 = 128'h3c4fcf098815f7aba6d2ae2816157e2b;
    k2 = random_key();
    stage_keys(k1, k2);
    timed_command("load", HF_KEY_LOAD, 1, 3, 14);
    check(model_last_key(k1) == 128'ha60c63b6c80c3fe18925eec9a8f914d0,
          "model: FIPS 197 last round key");

    // Reload with new keys, then erase, then erase an invalid key ID
    load_key("reload", 1, 5, random_key(), random_key());
    timed_command("erase", HF_KEY_ERASE, 1, 0, 4);
    commit(HF_KEY_ERASE, 2, 7);
    finish("erase of an invalid key ID");

    // Refusals
    stage_keys(random_key(), random_key());
    commit(HF_KEY_LOAD, 0, 0);
    settle("key ID 0");
    commit(HF_KEY_ERASE, 0, 0);
    settle("erase of key ID 0");
    commit(HF_KEY_LOAD, 4, NumHosts);
    settle("owner out of range");
    commit(HF_KEY_LOAD, 4, 7);
    settle("owner 7 out of range");
    commit(HF_KEY_ERASE, 4, 7);
    finish("erase ignores the owner");
    load_key("load for extents", 6, 2, random_key(), random_key());
    extent_inc(6);
    extent_inc(6);
    commit(HF_KEY_LOAD, 6, 2);
    settle("load in use");
    commit(HF_KEY_ERASE, 6, 0);
    settle("erase in use");
    extent_dec(6);
    commit(HF_KEY_ERASE, 6, 0);
    settle("erase with one extent left");
    extent_dec(6);
    next_cycle();
    path_busy = 1'b1;
    commit(HF_KEY_LOAD, 7, 1);
    settle("path busy");
    next_cycle();
    path_busy = 1'b0;

    // A refused commit clears the staging registers, so the next load takes zero keys
    commit(HF_KEY_LOAD, 8, 1);
    finish("load after a refused commit");

    // Wait for retires arriving later, staging writes and a busy refusal meanwhile
    busy_hold[9]  = 60;
    busy_hold[10] = 200;
    stage_keys(random_key(), random_key());
    commit(HF_KEY_LOAD, 9, 4);
    repeat (5) next_cycle();
    check(status.busy === 1'b1 && busy === 1'b1,
          "wait: busy while the subchannels hold the key ID");
    stage_keys(random_key(), random_key());
    commit(HF_KEY_ERASE, 10, 0);
    repeat (20) next_cycle();
    check(expected_writes.size() == 1, "wait: no key write while busy");
    finish("wait for retires");
    waits_seen++;
    commit(HF_KEY_LOAD, 11, 5);
    finish("load of the staging written during the wait");

    // A busy refusal in the last cycle of a command holds its end for a cycle
    busy_hold[12] = 3;
    stage_keys(random_key(), random_key());
    commit(HF_KEY_LOAD, 12, 0);
    for (int delay = 0; delay < 40 && key_wr_valid !== 1'b1; delay++) next_cycle();
    check(key_wr_valid === 1'b1, "end: key write seen");
    commit(HF_KEY_ERASE, 13, 0);
    finish("refusal at the end of a command");
  endtask

  // Random commands, extent traffic and busy bits
  task automatic random_commands(int count);
    int id;
    int owner;
    bit overlap;
    hf_key_op_e op;
    for (int n = 0; n < count; n++) begin
      // Move some extents between commands
      repeat ($urandom_range(
          3
      )) begin
        id = 1 + int'($urandom_range(7));
        if (model_valid[id] && $urandom_range(2) == 0) extent_inc(id);
        else if (model_extents[id] > 0) extent_dec(id);
      end

      // Raise subchannel busy bits
      repeat ($urandom_range(4)) busy_hold[random_id()] = int'($urandom_range(40));

      if ($urandom_range(3) != 0) stage_keys(random_key(), random_key());
      id = ($urandom_range(15) == 0) ? 0 : 1 + int'($urandom_range(7));
      owner = int'($urandom_range(7));
      op = hf_key_op_e'($urandom_range(3) == 0);
      path_busy = $urandom_range(15) == 0;

      // Hold the key ID busy long enough that a second commit meets the running command
      overlap = $urandom_range(3) == 0;
      if (overlap) busy_hold[id] = 20 + int'($urandom_range(20));
      commit(op, id, owner);
      next_cycle();
      path_busy = 1'b0;
      if (model_running) begin
        if (overlap) begin
          repeat ($urandom_range(12)) next_cycle();
          commit(hf_key_op_e'($urandom_range(1)), random_id(), int'($urandom_range(7)));
        end
        finish($sformatf("random command %0d", n));
      end else begin
        settle($sformatf("random refusal %0d", n));
      end
      if (n % 200 == 199) begin
        $display("[%0d] random: %0d commands, %0d loads, %0d erases, %0d failures", cycle, n + 1,
                 loads_done, erases_done, failed);
      end
    end
  endtask

  // Reset in the middle of a command
  task automatic reset_in_command();
    busy_hold[20] = 100;
    stage_keys(random_key(), random_key());
    commit(HF_KEY_LOAD, 20, 1);
    repeat (30) next_cycle();
    check(status.busy === 1'b1 && key_wr_valid === 1'b0, "reset: command waiting");
    $display("[%0d] reset in the middle of a load", cycle);
    reset_block("reset in a command");
    next_cycle();
    check(key_wr_valid === 1'b0, "reset: no key write after reset");

    // The staging registers are cleared too, and a command is taken in the first cycle
    commit(HF_KEY_LOAD, 20, 1);
    finish("load after reset");
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_hf_key_mgr: seed %0d", seed);
    idle_inputs();
    key_busy = '0;
    path_busy = 1'b0;
    rst_ni = 1'b0;
    reset_block("reset");

    directed();
    $display("[%0d] directed: %0d loads, %0d erases, %0d failures", cycle, loads_done, erases_done,
             failed);
    random_commands(RandomCommands);
    reset_in_command();

    for (int why = 0; why <= int'(HF_KEY_WHY_OWNER); why++) begin
      check(why_seen[why] > 0, $sformatf("reason %0d never seen", why));
    end
    $display("key_mgr: %0d loads, %0d erases, %0d waits on busy, reasons %0d %0d %0d %0d %0d",
             loads_done, erases_done, waits_seen, why_seen[0], why_seen[1], why_seen[2],
             why_seen[3], why_seen[4]);
    $display("key_mgr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 2000000);
    fail("watchdog");
    $display("key_mgr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
