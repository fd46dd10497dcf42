// XTS write path unit testbench

module tb_hf_xts_wr;
  import hf_pkg::*;
  import hf_aes_pkg::*;

  typedef logic [15:0] tag_t;
  typedef logic [HF_DATA_W-1:0] line_t;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam longint TweakLatency = AES_LATENCY + 2;
  localparam longint EncLatency = AES_LATENCY + 3;
  localparam int Contexts = Cfg.RdCtx;
  localparam int KeyIds = Cfg.KeyIds;
  localparam longint CycleLimit = 200000;
  localparam longint ReportCycles = 5000;
  localparam longint KnownVectors = 7;
  localparam tag_t DirectTag = 16'h8000;

  import "DPI-C" function void hf_model_xts_tweak(
    input bit [127:0] key2,
    input int subch,
    input longint line,
    output bit [127:0] tweak
  );
  import "DPI-C" function void hf_model_xts_encrypt(
    input bit [127:0] key1,
    input bit [127:0] key2,
    input int subch,
    input longint line,
    input bit [511:0] in,
    output bit [511:0] out
  );

  logic clk;
  logic rst_ni;
  logic [HF_SUBCH_W-1:0] subch;

  // Tweak engine
  logic issue_valid;
  logic [HF_KEY_ID_W-1:0] issue_key_id;
  logic [HF_SUB_LINE_W-1:0] issue_line;
  logic issue_read;
  logic [HF_RCTX_W-1:0] issue_rctx;
  tag_t issue_meta;
  logic tweak_key_rd_valid;
  logic [HF_KEY_ID_W-1:0] tweak_key_rd_id;
  logic [HF_AES_W-1:0] tweak_key_rd;
  logic wr_valid;
  logic [HF_KEY_ID_W-1:0] wr_key_id;
  logic [HF_AES_W-1:0] wr_tweak;
  tag_t wr_meta;
  logic [1:0] tweak_rd_valid;
  logic [1:0][HF_RCTX_W-1:0] tweak_rd_ctx;
  logic [1:0][HF_AES_W-1:0] tweak_rd;
  logic [Contexts-1:0] tweak_ready;

  // Encryptor
  logic enc_in_valid;
  line_t enc_in_data;
  logic [HF_KEY_ID_W-1:0] enc_in_key_id;
  logic [HF_AES_W-1:0] enc_in_tweak;
  tag_t enc_in_meta;
  logic enc_key_rd_valid;
  logic [HF_KEY_ID_W-1:0] enc_key_rd_id;
  logic [HF_AES_W-1:0] enc_key_rd;
  logic enc_out_valid;
  line_t enc_out_data;
  tag_t enc_out_meta;
  logic retire_valid;
  logic [HF_KEY_ID_W-1:0] retire_id;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hf_xts_tweak #(
      .Cfg   (Cfg),
      .meta_t(tag_t)
  ) u_tweak (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .subch_i             (subch),
      .issue_valid_i       (issue_valid),
      .issue_key_id_i      (issue_key_id),
      .issue_line_i        (issue_line),
      .issue_read_i        (issue_read),
      .issue_rctx_i        (issue_rctx),
      .issue_meta_i        (issue_meta),
      .tweak_key_rd_valid_o(tweak_key_rd_valid),
      .tweak_key_rd_id_o   (tweak_key_rd_id),
      .tweak_key_rd_i      (tweak_key_rd),
      .wr_valid_o          (wr_valid),
      .wr_key_id_o         (wr_key_id),
      .wr_tweak_o          (wr_tweak),
      .wr_meta_o           (wr_meta),
      .tweak_rd_valid_i    (tweak_rd_valid),
      .tweak_rd_ctx_i      (tweak_rd_ctx),
      .tweak_rd_o          (tweak_rd),
      .tweak_ready_o       (tweak_ready)
  );

  hf_xts_enc #(
      .meta_t(tag_t)
  ) u_enc (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .in_valid_i        (enc_in_valid),
      .in_data_i         (enc_in_data),
      .in_key_id_i       (enc_in_key_id),
      .in_tweak_i        (enc_in_tweak),
      .in_meta_i         (enc_in_meta),
      .enc_key_rd_valid_o(enc_key_rd_valid),
      .enc_key_rd_id_o   (enc_key_rd_id),
      .enc_key_rd_i      (enc_key_rd),
      .out_valid_o       (enc_out_valid),
      .out_data_o        (enc_out_data),
      .out_meta_o        (enc_out_meta),
      .key_retire_valid_o(retire_valid),
      .key_retire_id_o   (retire_id)
  );

  // Command waiting for its tweak
  typedef struct {
    longint due;
    tag_t tag;
    bit read;
    logic [HF_KEY_ID_W-1:0] key_id;
    int subch;
    logic [HF_SUB_LINE_W-1:0] line;
    logic [HF_RCTX_W-1:0] rctx;
  } cmd_t;

  // Line waiting for its ciphertext
  typedef struct {
    longint due;
    tag_t tag;
    logic [HF_KEY_ID_W-1:0] key_id;
    line_t data;
  } line_exp_t;

  // Write command known to the tweak path
  typedef struct {
    int subch;
    logic [HF_SUB_LINE_W-1:0] line;
    int vector;
  } write_t;

  // Known answer used on the path
  typedef struct {
    int number;
    logic [HF_AES_W-1:0] key1;
    logic [HF_AES_W-1:0] key2;
    logic [HF_SUB_LINE_W-1:0] dusn;
    line_t plain;
    line_t cipher;
    int bytes;
  } vector_t;

  // Run state
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  logic [63:0] rng = 64'h1;
  bit in_reset;
  bit release_pending;
  bit started;

  // Keys held by the testbench key store
  logic [HF_AES_W-1:0] key1[KeyIds];
  logic [HF_AES_W-1:0] key2[KeyIds];

  // Traffic settings
  int issue_pct;
  int read_pct;
  int zero_key_pct;
  int direct_pct;
  int store_read_pct;

  // Scoreboards
  cmd_t cmd_queue[$];
  line_exp_t line_queue[$];
  write_t writes[tag_t];
  tag_t next_tag;
  tag_t next_direct;
  longint ctx_busy_until[Contexts];
  bit ready_exp[Contexts];
  logic [HF_AES_W-1:0] ctx_tweak[Contexts];
  int ready_set_ctx[$];
  bit [1:0] store_check;
  logic [1:0][HF_AES_W-1:0] store_exp;
  int fresh_ctx[$];

  // Known answers and counters
  vector_t vectors[$];
  int vector_next;
  longint commands = 0;
  longint lines_out = 0;
  longint keyed_lines = 0;
  longint tweaks_stored = 0;
  longint store_reads = 0;
  longint known_lines = 0;

  function automatic void fail(string msg);
    failed++;
    if (printed < 30) $display("[%0d] ERROR %s", cycle, msg);
    printed++;
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Draw from a fixed-seed xorshift generator
  function automatic logic [63:0] rng_next();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int rng_below(int bound);
    logic [63:0] value = rng_next();
    return int'(value[31:0] % 32'(bound));
  endfunction

  function automatic logic [HF_AES_W-1:0] rng_block();
    return {rng_next(), rng_next()};
  endfunction

  function automatic line_t rng_line();
    return {rng_block(), rng_block(), rng_block(), rng_block()};
  endfunction

  function automatic logic [HF_AES_W-1:0] model_tweak(logic [HF_KEY_ID_W-1:0] id, int subch_num,
                                                      logic [HF_SUB_LINE_W-1:0] line);
    bit [127:0] tweak;
    hf_model_xts_tweak(key2[id], subch_num, longint'(line), tweak);
    return tweak;
  endfunction

  function automatic line_t model_line(logic [HF_KEY_ID_W-1:0] id, int subch_num,
                                       logic [HF_SUB_LINE_W-1:0] line, line_t plain);
    bit [511:0] cipher;
    if (id == '0) return plain;
    hf_model_xts_encrypt(key1[id], key2[id], subch_num, longint'(line), plain, cipher);
    return cipher;
  endfunction

  // Load every key ID with fresh keys, key ID 0 holds none
  function automatic void load_keys();
    key1[0] = '0;
    key2[0] = '0;
    for (int k = 1; k < KeyIds; k++) begin
      key1[k] = rng_block();
      key2[k] = rng_block();
    end
  endfunction

  function automatic logic [HF_KEY_ID_W-1:0] pick_key_id();
    if (rng_below(100) < zero_key_pct) return '0;
    return HF_KEY_ID_W'(1 + rng_below(KeyIds - 1));
  endfunction

  // Key store, data the cycle after valid and noise in every other cycle
  always_ff @(posedge clk) begin
    tweak_key_rd <= tweak_key_rd_valid ? key2[tweak_key_rd_id] : {$urandom, $urandom, $urandom, $urandom};
    enc_key_rd <= enc_key_rd_valid ? key1[enc_key_rd_id] : {$urandom, $urandom, $urandom, $urandom};
  end

  // Check the tweak engine outputs of this cycle
  function automatic void observe_tweak();
    bit   write_due = 1'b0;
    cmd_t cmd;

    // Apply the store writes of last cycle
    while (ready_set_ctx.size() > 0) begin
      int c = ready_set_ctx.pop_front();
      ready_exp[c] = 1'b1;
      fresh_ctx.push_back(c);
    end

    // Compare the ready bits and last cycle's store reads
    for (int c = 0; c < Contexts; c++) begin
      if (tweak_ready[c] !== ready_exp[c]) begin
        fail($sformatf(
             "tweak: ready of context %0d is %b, %b expected", c, tweak_ready[c], ready_exp[c]));
      end
    end
    passed++;
    for (int p = 0; p < 2; p++) begin
      if (store_check[p]) begin
        check(tweak_rd[p] === store_exp[p], $sformatf(
              "tweak: store port %0d read %h, %h expected", p, tweak_rd[p], store_exp[p]));
        store_reads++;
      end
    end

    // Pass the commands due in this cycle, whose read tweaks count from the next
    while (cmd_queue.size() > 0 && cmd_queue[0].due == cycle) begin
      cmd = cmd_queue.pop_front();
      if (cmd.read) begin
        if (cmd.key_id != '0) begin
          ctx_tweak[cmd.rctx] = model_tweak(cmd.key_id, cmd.subch, cmd.line);
          ready_set_ctx.push_back(int'(cmd.rctx));
          tweaks_stored++;
        end
        continue;
      end
      write_due = 1'b1;
      check(wr_valid === 1'b1, $sformatf("tweak: write tag %h missing", cmd.tag));
      check(wr_meta === cmd.tag, $sformatf("tweak: tag %h out, %h due", wr_meta, cmd.tag));
      check(wr_key_id === cmd.key_id, $sformatf(
            "tweak: tag %h key ID %0d, %0d expected", cmd.tag, wr_key_id, cmd.key_id));
      if (cmd.key_id != '0) begin
        check(wr_tweak === model_tweak(cmd.key_id, cmd.subch, cmd.line), $sformatf(
              "tweak: tag %h T0 %h, model %h",
              cmd.tag,
              wr_tweak,
              model_tweak(
                  cmd.key_id, cmd.subch, cmd.line
              )
              ));
      end
    end
    if (!write_due) check(wr_valid === 1'b0, "tweak: write output with nothing due");
    check(cmd_queue.size() == 0 || cmd_queue[0].due > cycle, "tweak: command left behind");
  endfunction

  // Check the encryptor outputs of this cycle
  function automatic void observe_enc();
    line_exp_t exp;
    if (line_queue.size() > 0 && line_queue[0].due == cycle) begin
      exp = line_queue.pop_front();
      check(enc_out_valid === 1'b1, $sformatf("enc: line %h missing", exp.tag));
      check(enc_out_meta === exp.tag, $sformatf("enc: line %h out, %h due", enc_out_meta, exp.tag));
      check(enc_out_data === exp.data, $sformatf(
            "enc: line %h key ID %0d data %h, expected %h",
            exp.tag,
            exp.key_id,
            enc_out_data,
            exp.data
            ));
      check(retire_valid === (exp.key_id != '0), $sformatf(
            "enc: line %h retire %b", exp.tag, retire_valid));
      if (exp.key_id != '0) begin
        check(retire_id === exp.key_id, $sformatf(
              "enc: line %h retire ID %0d, %0d expected", exp.tag, retire_id, exp.key_id));
      end
      lines_out++;
      if (exp.key_id != '0) keyed_lines++;
    end else begin
      check(enc_out_valid === 1'b0 && retire_valid === 1'b0, "enc: output with nothing due");
    end
    check(line_queue.size() == 0 || line_queue[0].due > cycle, "enc: line left behind");
  endfunction

  // Pick a read context that has no tweak in flight
  function automatic int pick_context();
    for (int tries = 0; tries < 8; tries++) begin
      int c = rng_below(Contexts);
      if (ctx_busy_until[c] < cycle) return c;
    end
    return -1;
  endfunction

  // Drive the tweak engine for this cycle
  function automatic void drive_tweak();
    int c;
    cmd_t cmd;
    vector_t vector;
    issue_valid  = 1'b0;
    issue_key_id = HF_KEY_ID_W'(rng_next());
    issue_line   = HF_SUB_LINE_W'(rng_next());
    issue_read   = 1'(rng_next());
    issue_rctx   = HF_RCTX_W'(rng_next());
    issue_meta   = tag_t'(rng_next());

    if (!in_reset && vector_next < vectors.size()) begin
      vector = vectors[vector_next];
      issue_valid = 1'b1;
      issue_key_id = HF_KEY_ID_W'(1 + vector_next);
      issue_line = vector.dusn;
      issue_read = 1'b0;
      writes[next_tag] = '{subch: int'(subch), line: issue_line, vector: vector_next};
      vector_next++;
    end else if (!in_reset && rng_below(100) < issue_pct) begin
      issue_valid  = 1'b1;
      issue_key_id = pick_key_id();
      issue_read   = 1'b0;
      if (rng_below(100) < read_pct) begin
        c = pick_context();
        if (c >= 0) begin
          issue_read = 1'b1;
          issue_rctx = HF_RCTX_W'(c);
        end
      end
      if (!issue_read) writes[next_tag] = '{subch: int'(subch), line: issue_line, vector: -1};
    end

    if (issue_valid) begin
      issue_meta = next_tag;
      cmd = '{
          due: cycle + TweakLatency,
          tag: next_tag,
          read: issue_read,
          key_id: issue_key_id,
          subch: int'(subch),
          line: issue_line,
          rctx: issue_rctx
      };
      cmd_queue.push_back(cmd);
      next_tag = (next_tag + 1) % DirectTag;
      commands++;
      if (issue_read) begin
        ctx_busy_until[issue_rctx] = cycle + TweakLatency;
        ready_exp[issue_rctx] = 1'b0;
      end
    end
  endfunction

  // Read the tweak store, often at a context whose tweak has just arrived
  function automatic void drive_store();
    int c;
    for (int p = 0; p < 2; p++) begin
      tweak_rd_valid[p] = 1'b0;
      tweak_rd_ctx[p] = HF_RCTX_W'(rng_next());
      store_check[p] = 1'b0;
      if (in_reset || rng_below(100) >= store_read_pct) continue;
      c = rng_below(Contexts);
      if (fresh_ctx.size() > 0 && rng_below(2) == 0) c = fresh_ctx[rng_below(fresh_ctx.size())];
      tweak_rd_valid[p] = 1'b1;
      tweak_rd_ctx[p] = HF_RCTX_W'(c);
      store_check[p] = ready_exp[c];
      store_exp[p] = ctx_tweak[c];
    end
    fresh_ctx.delete();
  endfunction

  // Feed the encryptor from the tweak output, or a line of its own in a free cycle
  function automatic void drive_enc();
    write_t write;
    line_t plain;
    line_t expected;
    logic [HF_SUB_LINE_W-1:0] line;
    enc_in_valid  = 1'b0;
    enc_in_data   = rng_line();
    enc_in_key_id = HF_KEY_ID_W'(rng_next());
    enc_in_tweak  = rng_block();
    enc_in_meta   = tag_t'(rng_next());
    if (in_reset) return;

    if (wr_valid === 1'b1) begin
      if (!writes.exists(wr_meta)) begin
        fail($sformatf("enc: tweak output with unknown tag %h", wr_meta));
        return;
      end
      write = writes[wr_meta];
      writes.delete(wr_meta);
      plain = rng_line();
      if (write.vector >= 0) plain = vectors[write.vector].plain;
      expected = model_line(wr_key_id, write.subch, write.line, plain);

      // Take a known answer's bytes from the standard, not from the model
      if (write.vector >= 0) begin
        for (int b = 0; b < vectors[write.vector].bytes; b++) begin
          expected[8*b+:8] = vectors[write.vector].cipher[8*b+:8];
        end
        known_lines++;
      end
      enc_in_valid  = 1'b1;
      enc_in_data   = plain;
      enc_in_key_id = wr_key_id;
      enc_in_tweak  = wr_tweak;
      enc_in_meta   = wr_meta;
    end else if (rng_below(100) < direct_pct) begin
      line          = HF_SUB_LINE_W'(rng_next());
      enc_in_valid  = 1'b1;
      enc_in_data   = rng_line();
      enc_in_key_id = pick_key_id();
      if (enc_in_key_id != '0) enc_in_tweak = model_tweak(enc_in_key_id, int'(subch), line);
      enc_in_meta = DirectTag | next_direct;
      next_direct = (next_direct + 1) % DirectTag;
      expected = model_line(enc_in_key_id, int'(subch), line, enc_in_data);
    end

    if (enc_in_valid) begin
      line_queue.push_back('{due: cycle + EncLatency, tag: enc_in_meta, key_id: enc_in_key_id,
                           data: expected});
    end
  endfunction

  task automatic step();
    @(negedge clk);
    if (release_pending) begin
      rst_ni = 1'b1;
      in_reset = 1'b0;
      release_pending = 1'b0;
    end
    if (started) begin
      observe_tweak();
      observe_enc();
    end
    drive_tweak();
    drive_store();
    drive_enc();
    cycle++;
    if (cycle % ReportCycles == 0) begin
      $display("[%0d] %0d commands, %0d lines out (%0d keyed), %0d tweaks stored, %0d failures",
               cycle, commands, lines_out, keyed_lines, tweaks_stored, failed);
    end
    if (cycle > CycleLimit) begin
      fail($sformatf("watchdog: %0d cycles", CycleLimit));
      $display("xts_wr: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_hf_xts_wr: stopped by the watchdog");
    end
  endtask

  // Reset both units between the edges with traffic in flight, then change the subchannel and keys
  task automatic reset_units(int cycles, int new_subch);
    $display("[%0d] reset with %0d commands and %0d lines in flight", cycle, cmd_queue.size(),
             line_queue.size());
    @(posedge clk);
    #2;
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    cmd_queue.delete();
    line_queue.delete();
    writes.delete();
    fresh_ctx.delete();
    ready_set_ctx.delete();
    store_check = '0;
    for (int c = 0; c < Contexts; c++) begin
      ready_exp[c] = 1'b0;
      ctx_busy_until[c] = -1;
    end
    repeat (cycles) step();
    subch = HF_SUBCH_W'(new_subch);
    load_keys();
    release_pending = 1'b1;
  endtask

  task automatic drain();
    while (cmd_queue.size() > 0 || line_queue.size() > 0) step();
  endtask

  task automatic run_phase(string name, longint cycles, int issue, int read, int zero, int direct,
                           int store, int reset_every);
    longint start = cycle;
    int start_failed = failed;
    issue_pct = issue;
    read_pct = read;
    zero_key_pct = zero;
    direct_pct = direct;
    store_read_pct = store;
    $display("[%0d] %s: started", cycle, name);
    while (cycle - start < cycles) begin
      if (reset_every > 0 && rng_below(reset_every) == 0) begin
        reset_units(1 + rng_below(4), rng_below(HF_MAX_SUBCH));
      end else if (rng_below(400) == 0) begin
        issue_pct  = 0;
        direct_pct = 0;
        repeat (1 + rng_below(20)) step();
        issue_pct  = issue;
        direct_pct = direct;
      end else begin
        step();
      end
    end
    issue_pct  = 0;
    direct_pct = 0;
    drain();
    repeat (2) step();
    $display("[%0d] %s: %0d cycles, %0d failures", cycle, name, cycle - start,
             failed - start_failed);
  endtask

  // Read the IEEE 1619 vectors whose data unit number fits the line address
  function automatic void load_vectors(string path);
    int file;
    string text;
    string field;
    string value;
    vector_t vector;
    int seen = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    vector = '{default: '0};
    while ($fgets(
        text, file
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%s %s", field, value) != 2) begin
        fail($sformatf("%s: malformed line %s", path, text));
        continue;
      end
      if (field == "vector") begin
        vector = '{default: '0};
        vector.number = value.atoi();
        seen++;
      end else if (field == "key1" || field == "key2") begin
        logic [HF_AES_W-1:0] key = '0;
        for (int b = 0; b < HF_AES_W / 8; b++)
        key[8*b+:8] = 8'(value.substr(2 * b, 2 * b + 1).atohex());
        if (field == "key1") vector.key1 = key;
        else vector.key2 = key;
      end else if (field == "dusn") begin
        vector.dusn  = HF_SUB_LINE_W'(value.atohex());
        vector.bytes = (value.len() <= 2 * HF_SUB_LINE_W / 8) ? 0 : -1;
      end else if (field == "ptx" || field == "ctx") begin
        int bytes = value.len() / 2;
        if (bytes > HF_DATA_W / 8) bytes = HF_DATA_W / 8;
        if (field == "ptx") begin
          for (int b = 0; b < bytes; b++)
          vector.plain[8*b+:8] = 8'(value.substr(2 * b, 2 * b + 1).atohex());
        end else begin
          for (int b = 0; b < bytes; b++)
          vector.cipher[8*b+:8] = 8'(value.substr(2 * b, 2 * b + 1).atohex());
          if (vector.bytes == 0) begin
            vector.bytes = bytes;
            vectors.push_back(vector);
            $display("vector %0d: data unit %0d, first %0d bytes checked", vector.number,
                     vector.dusn, bytes);
          end else begin
            $display("vector %0d: data unit number does not fit the line address, left out",
                     vector.number);
          end
        end
      end
    end
    $fclose(file);
    check(seen == 9, $sformatf("%s holds %0d vectors, 9 expected", path, seen));
    check(vectors.size() == KnownVectors, $sformatf(
          "%0d vectors fit, %0d expected", vectors.size(), KnownVectors));
  endfunction

  initial begin
    automatic int seed = 1;
    automatic string fixture_path = "dv/tests/fixtures/ieee1619_xts_aes128.txt";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("fixture=%s", fixture_path));
    rng = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    $display("xts_wr: seed %0d, tweak latency %0d, encryptor latency %0d", seed, TweakLatency,
             EncLatency);

    // Start in reset with every input idle
    rst_ni = 1'b0;
    in_reset = 1'b1;
    subch = '0;
    issue_valid = 1'b0;
    enc_in_valid = 1'b0;
    tweak_rd_valid = '0;
    store_check = '0;
    issue_pct = 0;
    direct_pct = 0;
    store_read_pct = 0;
    zero_key_pct = 0;
    read_pct = 0;
    for (int c = 0; c < Contexts; c++) begin
      ready_exp[c] = 1'b0;
      ctx_busy_until[c] = -1;
      ctx_tweak[c] = '0;
    end
    load_keys();
    load_vectors(fixture_path);
    vector_next = vectors.size();
    repeat (3) step();
    started = 1'b1;
    release_pending = 1'b1;

    // Known answers at subchannel 0, each under a key ID of its own
    for (int v = 0; v < vectors.size(); v++) begin
      key1[1+v] = vectors[v].key1;
      key2[1+v] = vectors[v].key2;
    end
    vector_next = 0;
    run_phase("known answers", 20, 0, 0, 0, 0, 0, 0);
    check(known_lines == KnownVectors, $sformatf("%0d known answers run", known_lines));

    // Random traffic, one command and one line a cycle at most
    reset_units(2, 5);
    run_phase("writes every cycle", 6000, 100, 0, 15, 100, 0, 0);
    run_phase("mixed with resets", 12000, 100, 50, 15, 100, 60, 1500);
    run_phase("sparse with resets", 8000, 40, 50, 25, 40, 40, 1000);
    run_phase("reads every cycle", 6000, 100, 100, 10, 100, 100, 0);
    run_phase("key ID 0 only", 2000, 100, 50, 100, 100, 50, 0);

    $display("xts_wr: %0d commands, %0d lines (%0d keyed), %0d tweaks stored, %0d store reads",
             commands, lines_out, keyed_lines, tweaks_stored, store_reads);
    check(keyed_lines > 0 && tweaks_stored > 0 && store_reads > 0, "traffic reached every check");
    $display("xts_wr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hf_xts_wr: %0d checks failed", failed);
    $finish;
  end

endmodule
