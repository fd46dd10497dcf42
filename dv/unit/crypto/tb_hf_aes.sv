// AES pipeline unit testbench

module tb_hf_aes;
  import hf_aes_pkg::*;

  typedef logic [31:0] meta_t;

  localparam int Latency = AES_LATENCY;
  localparam int Slots = 8;
  localparam longint ReportBlocks = 5000;
  localparam longint CycleLimit = 400000;
  localparam longint DrainLimit = 64;

  // Tag spaces of the two pipelines
  localparam meta_t EncTagBase = 32'h0000_0000;
  localparam meta_t DecTagBase = 32'h8000_0000;

  import "DPI-C" function void hf_model_aes_encrypt(
    input  bit [127:0] key,
    input  bit [127:0] in,
    output bit [127:0] out
  );
  import "DPI-C" function void hf_model_aes_decrypt(
    input  bit [127:0] key,
    input  bit [127:0] in,
    output bit [127:0] out
  );
  import "DPI-C" function void hf_model_aes_last_key(
    input  bit [127:0] key,
    output bit [127:0] last
  );
  import "DPI-C" function void hf_model_aes_decrypt_last(
    input  bit [127:0] last,
    input  bit [127:0] in,
    output bit [127:0] out
  );
  import "DPI-C" function void hf_model_xts_encrypt(
    input bit [127:0] key1,
    input bit [127:0] key2,
    input int subch,
    input longint line,
    input bit [511:0] in,
    output bit [511:0] out
  );
  import "DPI-C" function void hf_model_xts_decrypt(
    input bit [127:0] key1,
    input bit [127:0] key2,
    input int subch,
    input longint line,
    input bit [511:0] in,
    output bit [511:0] out
  );

  logic clk;
  logic rst_ni;

  logic enc_in_valid;
  aes_block_t enc_in_block;
  aes_block_t enc_in_key;
  meta_t enc_in_meta;
  logic enc_out_valid;
  aes_block_t enc_out_block;
  meta_t enc_out_meta;

  logic dec_in_valid;
  aes_block_t dec_in_block;
  aes_block_t dec_in_key;
  meta_t dec_in_meta;
  logic dec_out_valid;
  aes_block_t dec_out_block;
  meta_t dec_out_meta;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hf_aes_enc #(
      .meta_t(meta_t)
  ) u_enc (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_in_valid),
      .in_block_i (enc_in_block),
      .in_key_i   (enc_in_key),
      .in_meta_i  (enc_in_meta),
      .out_valid_o(enc_out_valid),
      .out_block_o(enc_out_block),
      .out_meta_o (enc_out_meta)
  );

  hf_aes_dec #(
      .meta_t(meta_t)
  ) u_dec (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_in_valid),
      .in_block_i (dec_in_block),
      .in_key_i   (dec_in_key),
      .in_meta_i  (dec_in_meta),
      .out_valid_o(dec_out_valid),
      .out_block_o(dec_out_block),
      .out_meta_o (dec_out_meta)
  );

  // Block waiting for its pipeline, with the key that pipeline takes
  typedef struct {
    aes_block_t key;
    aes_block_t block;
  } item_t;

  // Output due in one cycle
  typedef struct {
    bit         valid;
    aes_block_t block;
    meta_t      meta;
  } due_t;

  // Run state
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  logic [63:0] rng = 64'h1;

  // Sources and scoreboards
  item_t enc_queue[$];
  item_t dec_queue[$];
  int enc_random_left;
  int dec_random_left;
  int enc_valid_pct;
  int dec_valid_pct;
  bit chain;
  bit in_reset;
  due_t enc_due[Slots];
  due_t dec_due[Slots];
  meta_t enc_tag;
  meta_t dec_tag;

  // Keys and plaintexts of encrypted blocks, for the decryption of their output
  aes_block_t chain_last[meta_t];
  aes_block_t chain_plain[meta_t];

  // Counters
  longint enc_sent = 0;
  longint enc_seen = 0;
  longint dec_sent = 0;
  longint dec_seen = 0;
  longint chained = 0;
  longint enc_dropped = 0;
  longint dec_dropped = 0;
  longint last_output = 0;
  bit release_pending = 1'b0;

  function automatic void fail(string msg);
    failed++;
    if (printed < 30) $display("[%0d] ERROR %s", cycle, msg);
    printed++;
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Draw from a xorshift generator
  function automatic logic [63:0] rng_next();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int rng_below(int bound);
    logic [63:0] value = rng_next();
    return int'({32'b0, value[62:31]} % 64'(bound));
  endfunction

  function automatic aes_block_t rng_block();
    return {rng_next(), rng_next()};
  endfunction

  // Reverse the bytes of a value typed with byte 0 first
  function automatic aes_block_t from_text(logic [127:0] value);
    aes_block_t block;
    for (int k = 0; k < 16; k++) block[8*k+:8] = value[8*(15-k)+:8];
    return block;
  endfunction

  function automatic aes_block_t model_encrypt(aes_block_t key, aes_block_t block);
    bit [127:0] out;
    hf_model_aes_encrypt(key, block, out);
    return out;
  endfunction

  function automatic aes_block_t model_last_key(aes_block_t key);
    bit [127:0] out;
    hf_model_aes_last_key(key, out);
    return out;
  endfunction

  function automatic aes_block_t model_decrypt_last(aes_block_t last, aes_block_t block);
    bit [127:0] out;
    hf_model_aes_decrypt_last(last, block, out);
    return out;
  endfunction

  // Take the next block of a pipeline from its queue, then from the random stream
  function automatic bit next_item(bit decrypt, output item_t item);
    if (decrypt ? dec_queue.size() > 0 : enc_queue.size() > 0) begin
      item = decrypt ? dec_queue.pop_front() : enc_queue.pop_front();
      return 1'b1;
    end
    if ((decrypt ? dec_random_left : enc_random_left) > 0) begin
      item.key   = rng_block();
      item.block = rng_block();
      if (decrypt) begin
        item.key = model_last_key(item.key);
        dec_random_left--;
      end else begin
        enc_random_left--;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit sources_empty();
    return enc_queue.size() == 0 && dec_queue.size() == 0 && enc_random_left == 0 &&
        dec_random_left == 0;
  endfunction

  function automatic bit nothing_due();
    for (int s = 0; s < Slots; s++) begin
      if (enc_due[s].valid || dec_due[s].valid) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void clear_due();
    for (int s = 0; s < Slots; s++) begin
      if (enc_due[s].valid) enc_dropped++;
      if (dec_due[s].valid) dec_dropped++;
      enc_due[s] = '{valid: 1'b0, block: '0, meta: '0};
      dec_due[s] = '{valid: 1'b0, block: '0, meta: '0};
    end
  endfunction

  // Drive one cycle after the falling edge, with noise on idle inputs
  function automatic void drive();
    item_t item;
    int slot = int'((cycle + longint'(Latency)) % longint'(Slots));

    enc_in_valid = 1'b0;
    enc_in_block = rng_block();
    enc_in_key   = rng_block();
    enc_in_meta  = meta_t'(rng_next());
    if (rng_below(100) < enc_valid_pct && next_item(1'b0, item)) begin
      enc_in_valid = 1'b1;
      enc_in_block = item.block;
      enc_in_key   = item.key;
      enc_in_meta  = EncTagBase + enc_tag;
      enc_tag      = (enc_tag + 1) % DecTagBase;
    end

    dec_in_valid = 1'b0;
    dec_in_block = rng_block();
    dec_in_key   = rng_block();
    dec_in_meta  = meta_t'(rng_next());
    if (chain) begin
      // Feed the encryption output straight back in, keyed by its tag
      if (enc_out_valid && chain_last.exists(enc_out_meta)) begin
        dec_in_valid = 1'b1;
        dec_in_block = enc_out_block;
        dec_in_key   = chain_last[enc_out_meta];
        dec_in_meta  = enc_out_meta;
      end
    end else if (rng_below(100) < dec_valid_pct && next_item(1'b1, item)) begin
      dec_in_valid = 1'b1;
      dec_in_block = item.block;
      dec_in_key   = item.key;
      dec_in_meta  = DecTagBase + dec_tag;
      dec_tag      = (dec_tag + 1) % DecTagBase;
    end

    // Inputs in reset must be dropped
    if (in_reset) return;

    if (enc_in_valid) begin
      enc_due[slot] = '{
          valid: 1'b1,
          block: model_encrypt(enc_in_key, enc_in_block),
          meta: enc_in_meta
      };
      if (chain) begin
        chain_last[enc_in_meta]  = model_last_key(enc_in_key);
        chain_plain[enc_in_meta] = enc_in_block;
      end
      enc_sent++;
    end
    if (dec_in_valid) begin
      dec_due[slot] = '{
          valid: 1'b1,
          block: model_decrypt_last(dec_in_key, dec_in_block),
          meta: dec_in_meta
      };
      dec_sent++;
    end
  endfunction

  // Compare the outputs with what is due in this cycle
  function automatic void observe_one(string name, due_t due, logic valid, aes_block_t block,
                                      meta_t meta);
    if (!due.valid) begin
      if (valid !== 1'b0) fail($sformatf("%s: out_valid_o is %b with nothing due", name, valid));
      return;
    end
    if (valid !== 1'b1) begin
      fail($sformatf("%s: block %0h missing, out_valid_o is %b", name, due.meta, valid));
    end else if (meta !== due.meta) begin
      fail($sformatf("%s: meta %0h, expected %0h", name, meta, due.meta));
    end else if (block !== due.block) begin
      fail($sformatf("%s: block %0h gives %032h, expected %032h", name, meta, block, due.block));
    end else begin
      passed++;
    end
  endfunction

  function automatic void observe();
    int slot = int'(cycle % longint'(Slots));
    if (in_reset) begin
      check(enc_out_valid === 1'b0, "enc: out_valid_o during reset");
      check(dec_out_valid === 1'b0, "dec: out_valid_o during reset");
      return;
    end
    if (enc_due[slot].valid) begin
      enc_seen++;
      last_output = cycle;
      if (enc_seen % ReportBlocks == 0) begin
        $display("[%0d] %0d blocks encrypted, %0d decrypted, %0d failed", cycle, enc_seen,
                 dec_seen, failed);
      end
    end
    if (dec_due[slot].valid) begin
      dec_seen++;
      last_output = cycle;
      // A decrypted block of the chain must also be its original plaintext
      if (chain_plain.exists(dec_due[slot].meta) && dec_out_meta === dec_due[slot].meta) begin
        check(dec_out_block === chain_plain[dec_due[slot].meta], $sformatf(
              "dec: block %0h does not decrypt to its plaintext", dec_due[slot].meta));
        chain_plain.delete(dec_due[slot].meta);
        chain_last.delete(dec_due[slot].meta);
        chained++;
      end
    end
    observe_one("enc", enc_due[slot], enc_out_valid, enc_out_block, enc_out_meta);
    observe_one("dec", dec_due[slot], dec_out_valid, dec_out_block, dec_out_meta);
    enc_due[slot].valid = 1'b0;
    dec_due[slot].valid = 1'b0;
  endfunction

  task automatic step();
    @(negedge clk);

    // Release a pending reset at the falling edge, so the inputs of this cycle are taken
    if (release_pending) begin
      rst_ni = 1'b1;
      in_reset = 1'b0;
      release_pending = 1'b0;
    end
    drive();
    #1;
    observe();
    cycle++;
    if (cycle > CycleLimit) begin
      fail($sformatf("watchdog: %0d cycles", CycleLimit));
      $display("aes: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_hf_aes: stopped by the watchdog");
    end
  endtask

  // Run until every source is empty and every block is out, or stop early
  task automatic run_phase(string name, int enc_pct, int dec_pct, longint stop_after = 0);
    longint start = cycle;
    longint start_enc = enc_seen;
    longint start_dec = dec_seen;
    int start_failed = failed;
    enc_valid_pct = enc_pct;
    dec_valid_pct = dec_pct;
    last_output   = cycle;
    $display("[%0d] %s: started", cycle, name);
    while (!(sources_empty() && nothing_due())) begin
      step();
      if (stop_after > 0 && cycle - start >= stop_after) break;
      if (cycle - last_output > DrainLimit) begin
        fail($sformatf("%s: no output for %0d cycles", name, DrainLimit));
        break;
      end
    end
    $display("[%0d] %s: %0d blocks encrypted, %0d decrypted in %0d cycles, %0d failures", cycle,
             name, enc_seen - start_enc, dec_seen - start_dec, cycle - start,
             failed - start_failed);
  endtask

  // Reset both pipelines asynchronously with blocks in flight and valid inputs throughout
  task automatic reset_in_flight(int cycles);
    int in_flight = 0;
    for (int s = 0; s < Slots; s++) in_flight += int'(enc_due[s].valid) + int'(dec_due[s].valid);
    $display("[%0d] reset with %0d blocks in flight", cycle, in_flight);
    check(in_flight > 0, "reset: blocks in flight");

    // Assert between the edges, so only an asynchronous reset clears the outputs in time
    @(posedge clk);
    #2;
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    clear_due();
    chain = 1'b0;
    chain_last.delete();
    chain_plain.delete();
    enc_valid_pct = 100;
    dec_valid_pct = 100;
    repeat (cycles) step();
    release_pending = 1'b1;
  endtask

  // Read the FIPS 197 cipher examples, check the model on them and queue them
  function automatic int load_fips(string path);
    int file;
    int count = 0;
    string text;
    logic [127:0] key_text, plain_text, cipher_text, last_text;
    aes_block_t key, plain, cipher, last;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while ($fgets(
        text, file
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(
              text,
              "key %h plaintext %h ciphertext %h last %h",
              key_text,
              plain_text,
              cipher_text,
              last_text
          ) != 4) begin
        fail($sformatf("%s: malformed line %s", path, text));
        continue;
      end
      key = from_text(key_text);
      plain = from_text(plain_text);
      cipher = from_text(cipher_text);
      last = from_text(last_text);
      check(model_encrypt(key, plain) == cipher, $sformatf("model: %s encryption", path));
      check(model_last_key(key) == last, $sformatf("model: %s last round key", path));
      enc_queue.push_back('{key: key, block: plain});
      dec_queue.push_back('{key: last, block: cipher});
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  // Check the model on the generated vectors and queue the AES blocks
  function automatic int load_cases(string path, output int lines);
    int file;
    int count = 0;
    int subch;
    string text;
    logic [127:0] key1, key2, plain, cipher;
    logic [31:0] line;
    logic [511:0] plain_line, cipher_line;
    bit [511:0] out;
    bit [127:0] model_out;
    lines = 0;
    file  = $fopen(path, "r");
    if (file == 0) return 0;
    while ($fgets(
        text, file
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if (text.substr(0, 3) == "aes ") begin
        if ($sscanf(text, "aes %h %h %h", key1, plain, cipher) != 3) begin
          fail($sformatf("%s: malformed line %s", path, text));
          continue;
        end
        hf_model_aes_decrypt(key1, cipher, model_out);
        check(model_encrypt(key1, plain) == cipher && model_out == plain, $sformatf(
              "model: %s AES vector %0d", path, count));
        enc_queue.push_back('{key: key1, block: plain});
        dec_queue.push_back('{key: model_last_key(key1), block: cipher});
        count++;
      end else if (text.substr(0, 3) == "xts ") begin
        if ($sscanf(
                text, "xts %h %h %d %h %h %h", key1, key2, subch, line, plain_line, cipher_line
            ) != 6) begin
          fail($sformatf("%s: malformed line %s", path, text));
          continue;
        end
        hf_model_xts_encrypt(key1, key2, subch, longint'(line), plain_line, out);
        check(out == cipher_line, $sformatf("model: %s XTS line %0d encryption", path, lines));
        hf_model_xts_decrypt(key1, key2, subch, longint'(line), cipher_line, out);
        check(out == plain_line, $sformatf("model: %s XTS line %0d decryption", path, lines));
        lines++;
      end else begin
        fail($sformatf("%s: unknown line %s", path, text));
      end
    end
    $fclose(file);
    return count;
  endfunction

  initial begin
    automatic int seed = 1;
    automatic int blocks = 20000;
    automatic string fixture_path = "dv/tests/fixtures/fips197_aes128.txt";
    automatic string vector_path = "dv/tests/cases/xts_vectors.txt";
    automatic int known;
    automatic int generated;
    automatic int xts_lines;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("fixture=%s", fixture_path));
    void'($value$plusargs("vectors=%s", vector_path));
    rng = {32'(seed) ^ 32'h9e37_79b9, 32'h7f4a_7c15};
    $display("tb_hf_aes: seed %0d, %0d random blocks per pipeline", seed, blocks);

    // Hold reset from the random start, with noise on the inputs
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    chain    = 1'b0;
    enc_tag  = '0;
    dec_tag  = '0;
    clear_due();
    enc_valid_pct   = 50;
    dec_valid_pct   = 50;
    enc_random_left = 0;
    dec_random_left = 0;
    repeat (4) step();
    release_pending = 1'b1;

    // Known answers, then the generated blocks, back to back
    known = load_fips(fixture_path);
    check(known > 0, $sformatf("known answers from %s", fixture_path));
    generated = load_cases(vector_path, xts_lines);
    check(generated > 0 && xts_lines > 0, $sformatf("vectors from %s", vector_path));
    $display("tb_hf_aes: %0d FIPS 197 blocks, %0d generated blocks, model checked on %0d XTS lines",
             known, generated, xts_lines);
    run_phase("known answers", 100, 100);

    // Random blocks with a new key in every block and random gaps
    enc_random_left = blocks;
    dec_random_left = blocks;
    run_phase("random", 80, 80);
    enc_random_left = blocks / 4;
    dec_random_left = blocks / 4;
    run_phase("sparse", 25, 35);
    enc_random_left = blocks / 4;
    dec_random_left = blocks / 4;
    run_phase("back to back", 100, 100);

    // Decrypt what the encryption pipeline delivers
    chain = 1'b1;
    enc_random_left = blocks / 4;
    run_phase("round trip", 90, 0);

    // Reset in mid-traffic, then traffic from the first cycle after it
    enc_random_left = blocks / 4;
    run_phase("before reset", 100, 0, 200);
    dec_random_left = blocks / 4;
    reset_in_flight(3);
    run_phase("after reset", 100, 100);

    check(enc_sent == enc_seen + enc_dropped, "enc: every block sent came out or was reset");
    check(dec_sent == dec_seen + dec_dropped, "dec: every block sent came out or was reset");
    check(chained > 0, "round trip blocks checked");
    $display(
        "tb_hf_aes: %0d blocks encrypted, %0d decrypted, %0d round trips, %0d and %0d dropped by reset",
        enc_seen, dec_seen, chained, enc_dropped, dec_dropped);
    $display("aes: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hf_aes: %0d failures", failed);
    $finish;
  end

endmodule
