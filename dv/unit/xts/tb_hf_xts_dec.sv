// XTS read decryption unit testbench

module tb_hf_xts_dec;
  import hf_pkg::*;
  import hf_aes_pkg::*;

  typedef logic [31:0] meta_t;
  typedef logic [HF_DATA_W-1:0] line_t;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int DiscardStage = 2;
  localparam int Subch = 5;
  localparam int KeyIds = Cfg.KeyIds;
  localparam int Contexts = Cfg.RdCtx;
  localparam int Ring = 64;
  localparam int ReportLines = 2000;
  localparam longint CycleLimit = 200000;
  localparam longint DrainLimit = 64;

  // Latencies the documentation gives, from entry or corrector handshake to output
  localparam int MainLatency = AES_LATENCY + 2;
  localparam int CorrLatency = AES_LATENCY + 5;

  // Tag spaces of the two inputs
  localparam meta_t CorrTagBase = 32'h8000_0000;

  import "DPI-C" function void hf_model_aes_encrypt(
    input  bit [127:0] key,
    input  bit [127:0] in,
    output bit [127:0] out
  );
  import "DPI-C" function void hf_model_aes_last_key(
    input  bit [127:0] key,
    output bit [127:0] last
  );
  import "DPI-C" function void hf_model_xts_tweak(
    input  bit     [127:0] key2,
    input  int             subch,
    input  longint         line,
    output bit     [127:0] tweak
  );
  import "DPI-C" function void hf_model_xts_mul_alpha(
    input  bit [127:0] in,
    output bit [127:0] out
  );
  import "DPI-C" function void hf_model_xts_decrypt(
    input bit [127:0] key1,
    input bit [127:0] key2,
    input int subch,
    input longint line,
    input bit [511:0] in,
    output bit [511:0] out
  );
  import "DPI-C" function void hf_model_xts_decrypt_t0(
    input  bit [127:0] key1,
    input  bit [127:0] t0,
    input  bit [511:0] in,
    output bit [511:0] out
  );

  logic clk;
  logic rst_ni;

  // Main path
  logic in_valid;
  line_t in_data;
  logic [HF_KEY_ID_W-1:0] in_key_id;
  logic [HF_RCTX_W-1:0] in_arid;
  meta_t in_meta;
  logic discard;
  logic out_valid;
  logic out_discard;
  line_t out_data;
  meta_t out_meta;

  // Corrector path
  logic corr_in_valid;
  logic corr_in_ready;
  line_t corr_in_data;
  logic [HF_KEY_ID_W-1:0] corr_in_key_id;
  logic [HF_RCTX_W-1:0] corr_in_arid;
  meta_t corr_in_meta;
  logic corr_out_valid;
  line_t corr_out_data;
  meta_t corr_out_meta;

  // Stores
  logic [1:0] tweak_rd_valid;
  logic [1:0][HF_RCTX_W-1:0] tweak_rd_ctx;
  logic [1:0][HF_AES_W-1:0] tweak_rd;
  logic [Contexts-1:0] tweak_ready;
  logic [HF_KEY_DEC_PORTS-1:0] dec_key_rd_valid;
  logic [HF_KEY_DEC_PORTS-1:0][HF_KEY_ID_W-1:0] dec_key_rd_id;
  logic [HF_KEY_DEC_PORTS-1:0][HF_AES_W-1:0] dec_key_rd;
  logic [1:0] key_retire_valid;
  logic [1:0][HF_KEY_ID_W-1:0] key_retire_id;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hf_xts_dec #(
      .Cfg         (Cfg),
      .meta_t      (meta_t),
      .DiscardStage(DiscardStage)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .in_valid_i        (in_valid),
      .in_data_i         (in_data),
      .in_key_id_i       (in_key_id),
      .in_arid_i         (in_arid),
      .in_meta_i         (in_meta),
      .discard_i         (discard),
      .out_valid_o       (out_valid),
      .out_discard_o     (out_discard),
      .out_data_o        (out_data),
      .out_meta_o        (out_meta),
      .corr_in_valid_i   (corr_in_valid),
      .corr_in_ready_o   (corr_in_ready),
      .corr_in_data_i    (corr_in_data),
      .corr_in_key_id_i  (corr_in_key_id),
      .corr_in_arid_i    (corr_in_arid),
      .corr_in_meta_i    (corr_in_meta),
      .corr_out_valid_o  (corr_out_valid),
      .corr_out_data_o   (corr_out_data),
      .corr_out_meta_o   (corr_out_meta),
      .tweak_rd_valid_o  (tweak_rd_valid),
      .tweak_rd_ctx_o    (tweak_rd_ctx),
      .tweak_rd_i        (tweak_rd),
      .tweak_ready_i     (tweak_ready),
      .dec_key_rd_valid_o(dec_key_rd_valid),
      .dec_key_rd_id_o   (dec_key_rd_id),
      .dec_key_rd_i      (dec_key_rd),
      .key_retire_valid_o(key_retire_valid),
      .key_retire_id_o   (key_retire_id)
  );

  // Line on its way through the unit
  typedef struct {
    meta_t  tag;
    int     key_id;
    int     ctx;
    line_t  cipher;
    line_t  plain;
    bit     discard;
    longint entry;
  } item_t;

  // Run state
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  logic [63:0] rng = 64'h1;
  bit in_reset;
  bit release_pending = 1'b0;

  // Keys by key ID, K1, K2 and the last round key of K1
  aes_block_t key1[KeyIds];
  aes_block_t key2[KeyIds];
  aes_block_t key_last[KeyIds];

  // Tweak store, free contexts and keyed lines not yet retired per key ID
  aes_block_t tweak_mem[Contexts];
  int free_ctx[$];
  int key_open[KeyIds];

  // Sources
  item_t main_queue[$];
  item_t corr_queue[$];
  int random_left;
  int corr_only_left;
  int main_pct;
  int discard_pct;
  int corr_pct;
  int last_key_id;
  meta_t main_tag;
  meta_t corr_tag;

  // Corrector input held until taken
  bit corr_offered;
  item_t corr_offer;

  // Scoreboards in order, and discards due by cycle
  item_t main_flight[$];
  item_t corr_flight[$];
  bit discard_due[Ring];

  // Counters
  longint main_sent = 0;
  longint main_seen = 0;
  longint main_discarded = 0;
  longint corr_sent = 0;
  longint corr_seen = 0;
  longint dropped = 0;
  longint main_dropped = 0;
  longint corr_dropped = 0;
  longint known_lines = 0;
  longint corr_offer_cycles = 0;
  longint corr_accepts = 0;
  longint last_output = 0;
  int main_latency = -1;
  int corr_latency = -1;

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

  function automatic line_t rng_line();
    return {rng_block(), rng_block(), rng_block(), rng_block()};
  endfunction

  // Load random keys into every key ID but 0
  function automatic void load_keys();
    bit [127:0] last;
    for (int id = 1; id < KeyIds; id++) begin
      key1[id] = rng_block();
      key2[id] = rng_block();
      hf_model_aes_last_key(key1[id], last);
      key_last[id] = last;
    end
  endfunction

  function automatic void load_key(int id, aes_block_t k1, aes_block_t k2);
    bit [127:0] last;
    key1[id] = k1;
    key2[id] = k2;
    hf_model_aes_last_key(k1, last);
    key_last[id] = last;
  endfunction

  // Draw a key ID other than 0 and other than the last one drawn
  function automatic int next_key_id();
    int id;
    do id = 1 + rng_below(KeyIds - 1); while (id == last_key_id);
    last_key_id = id;
    return id;
  endfunction

  // Take a context, write its T0 into the store and mark it ready
  function automatic bit take_ctx(aes_block_t t0, output int ctx);
    int pick;
    if (free_ctx.size() == 0) return 1'b0;
    pick = rng_below(free_ctx.size());
    ctx  = free_ctx[pick];
    free_ctx.delete(pick);
    tweak_mem[ctx]   = t0;
    tweak_ready[ctx] = 1'b1;
    return 1'b1;
  endfunction

  function automatic void give_ctx(int ctx);
    tweak_ready[ctx] = 1'b0;
    free_ctx.push_back(ctx);
  endfunction

  function automatic void reset_ctx();
    free_ctx.delete();
    for (int c = 0; c < Contexts; c++) free_ctx.push_back(c);
    tweak_ready = '0;
  endfunction

  // Make a random keyed line of this subchannel with its model plaintext
  function automatic bit random_item(output item_t item);
    bit [127:0] t0;
    bit [511:0] plain;
    longint line;
    int ctx;
    item.key_id = next_key_id();
    line = longint'(rng_next() & 64'hffff_ffff);
    hf_model_xts_tweak(key2[item.key_id], Subch, line, t0);
    if (!take_ctx(t0, ctx)) return 1'b0;
    item.ctx    = ctx;
    item.cipher = rng_line();
    hf_model_xts_decrypt(key1[item.key_id], key2[item.key_id], Subch, line, item.cipher, plain);
    item.plain   = plain;
    item.discard = 1'b0;
    item.tag     = '0;
    item.entry   = 0;
    return 1'b1;
  endfunction

  function automatic bit sources_empty();
    return main_queue.size() == 0 && corr_queue.size() == 0 && random_left == 0 &&
        corr_only_left == 0 && !corr_offered;
  endfunction

  function automatic bit nothing_in_flight();
    return main_flight.size() == 0 && corr_flight.size() == 0;
  endfunction

  // Drive the main path
  function automatic void drive_main();
    item_t item;
    bit have;
    int slot = int'(cycle % longint'(Ring));

    discard = discard_due[slot];
    discard_due[slot] = 1'b0;

    in_valid = 1'b0;
    in_data = rng_line();
    in_key_id = HF_KEY_ID_W'(rng_next());
    in_arid = HF_RCTX_W'(rng_next());
    in_meta = meta_t'(rng_next());
    if (in_reset) begin
      in_valid = rng_below(2) == 1;
      discard  = rng_below(2) == 1;
      return;
    end
    if (rng_below(100) >= main_pct) return;

    have = 1'b0;
    if (main_queue.size() > 0) begin
      item = main_queue.pop_front();
      have = 1'b1;
    end else if (random_left > 0 && random_item(item)) begin
      random_left--;
      have = 1'b1;
    end
    if (!have) return;

    item.tag   = main_tag;
    item.entry = cycle;
    main_tag   = (main_tag + 1) % CorrTagBase;
    if (rng_below(100) < discard_pct) item.discard = 1'b1;
    in_valid  = 1'b1;
    in_key_id = HF_KEY_ID_W'(item.key_id);
    in_arid   = HF_RCTX_W'(item.ctx);
    in_meta   = item.tag;

    // Corrupt the line of a discard, and hand the stored line to the corrector later
    in_data   = item.discard ? item.cipher ^ (line_t'(1) << rng_below(HF_DATA_W)) : item.cipher;
    if (item.discard) discard_due[int'((cycle+longint'(DiscardStage))%longint'(Ring))] = 1'b1;
    key_open[item.key_id]++;
    main_flight.push_back(item);
    main_sent++;
  endfunction

  // Drive the corrector path, holding an offer until it is taken
  function automatic void drive_corr();
    item_t item;
    corr_in_valid  = 1'b0;
    corr_in_data   = rng_line();
    corr_in_key_id = HF_KEY_ID_W'(rng_next());
    corr_in_arid   = HF_RCTX_W'(rng_next());
    corr_in_meta   = meta_t'(rng_next());
    if (in_reset) begin
      corr_in_valid = rng_below(2) == 1;
      return;
    end
    if (!corr_offered && rng_below(100) < corr_pct) begin
      if (corr_queue.size() > 0) begin
        corr_offer   = corr_queue.pop_front();
        corr_offered = 1'b1;
      end else if (corr_only_left > 0 && random_item(item)) begin
        corr_only_left--;
        key_open[item.key_id]++;
        corr_offer   = item;
        corr_offered = 1'b1;
      end
      if (corr_offered) begin
        corr_offer.tag = CorrTagBase + corr_tag;
        corr_tag = (corr_tag + 1) % CorrTagBase;
      end
    end
    if (!corr_offered) return;
    corr_in_valid  = 1'b1;
    corr_in_data   = corr_offer.cipher;
    corr_in_key_id = HF_KEY_ID_W'(corr_offer.key_id);
    corr_in_arid   = HF_RCTX_W'(corr_offer.ctx);
    corr_in_meta   = corr_offer.tag;
  endfunction

  // Retire a key ID and check its count
  function automatic void retire(int port, int key_id);
    check(key_open[key_id] > 0, $sformatf("retire %0d: key ID %0d has no open line", port, key_id));
    if (key_open[key_id] > 0) key_open[key_id]--;
  endfunction

  function automatic void check_line(string name, item_t item, line_t data, meta_t meta,
                                     int latency, ref int measured, input int documented);
    if (meta !== item.tag) begin
      fail($sformatf("%s: tag %0h, expected %0h", name, meta, item.tag));
      return;
    end
    if (measured < 0) begin
      measured = latency;
      $display("[%0d] %s: latency %0d cycles", cycle, name, latency);
      check(latency == documented, $sformatf(
            "%s: latency %0d, documented %0d", name, latency, documented));
    end
    check(latency == measured, $sformatf(
          "%s: tag %0h took %0d cycles, not %0d", name, meta, latency, measured));
    if (!item.discard || name == "corr") begin
      check(data === item.plain, $sformatf(
            "%s: tag %0h gives %0h, expected %0h", name, meta, data, item.plain));
    end
  endfunction

  // Compare the outputs with the oldest lines in flight
  function automatic void observe();
    item_t item;
    if (in_reset) begin
      check(
          out_valid === 1'b0 && out_discard === 1'b0 && corr_out_valid === 1'b0 &&
                key_retire_valid === '0,
          "outputs during reset");
      return;
    end

    // Count the corrector handshakes
    if (corr_in_valid) corr_offer_cycles++;
    if (corr_in_valid && corr_in_ready) begin
      corr_accepts++;
      corr_offer.entry = cycle;
      corr_flight.push_back(corr_offer);
      corr_offered = 1'b0;
      corr_sent++;
    end

    // Main path output
    if (out_valid !== 1'b0 || out_discard !== 1'b0) begin
      last_output = cycle;
      if (main_flight.size() == 0) begin
        fail($sformatf("main: output %b/%b with no line in flight", out_valid, out_discard));
      end else begin
        item = main_flight.pop_front();
        check(out_discard === item.discard && out_valid === !item.discard, $sformatf(
              "main: tag %0h valid %b discard %b, expected discard %b",
              item.tag,
              out_valid,
              out_discard,
              item.discard
              ));
        check_line("main", item, out_data, out_meta, int'(cycle - item.entry), main_latency,
                   MainLatency);
        if (item.discard) begin
          // The corrector returns the stored line under the same context
          check(key_retire_valid[0] === 1'b0, "main: discarded line retired");
          corr_queue.push_back(item);
          main_discarded++;
        end else begin
          check(key_retire_valid[0] === 1'b1 && int'(key_retire_id[0]) == item.key_id, $sformatf(
                "main: tag %0h retired %b id %0d, expected id %0d",
                item.tag,
                key_retire_valid[0],
                key_retire_id[0],
                item.key_id
                ));
          retire(0, item.key_id);
          give_ctx(item.ctx);
        end
        main_seen++;
        if (main_seen % longint'(ReportLines) == 0) begin
          $display("[%0d] %0d main lines (%0d discarded), %0d corrector lines, %0d failed", cycle,
                   main_seen, main_discarded, corr_seen, failed);
        end
      end
    end else begin
      check(key_retire_valid[0] === 1'b0, "main: retire without output");
    end
    if (main_flight.size() > 0 && cycle - main_flight[0].entry > longint'(MainLatency)) begin
      fail($sformatf("main: tag %0h missing", main_flight[0].tag));
      void'(main_flight.pop_front());
    end

    // Corrector path output
    if (corr_out_valid !== 1'b0) begin
      last_output = cycle;
      if (corr_flight.size() == 0) begin
        fail("corr: output with no line in flight");
      end else begin
        item = corr_flight.pop_front();
        check_line("corr", item, corr_out_data, corr_out_meta, int'(cycle - item.entry),
                   corr_latency, CorrLatency);
        check(key_retire_valid[1] === 1'b1 && int'(key_retire_id[1]) == item.key_id, $sformatf(
              "corr: tag %0h retired %b id %0d, expected id %0d",
              item.tag,
              key_retire_valid[1],
              key_retire_id[1],
              item.key_id
              ));
        retire(1, item.key_id);
        give_ctx(item.ctx);
        corr_seen++;
      end
    end else begin
      check(key_retire_valid[1] === 1'b0, "corr: retire without output");
    end
    if (corr_flight.size() > 0 && cycle - corr_flight[0].entry > longint'(CorrLatency)) begin
      fail($sformatf("corr: tag %0h missing", corr_flight[0].tag));
      void'(corr_flight.pop_front());
    end
  endfunction

  // Behavioural stores, data the cycle after the read, noise otherwise
  function automatic aes_block_t noise(int port);
    logic [63:0] value = 64'(cycle) * 64'h9e37_79b9_7f4a_7c15 + 64'(port);
    return {value, value ^ 64'hd1b5_4a32_d192_ed03};
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      tweak_rd[p]   <= tweak_rd_valid[p] ? tweak_mem[int'(tweak_rd_ctx[p])] : noise(p);
      dec_key_rd[p] <= dec_key_rd_valid[p] ? key_last[int'(dec_key_rd_id[p])] : ~noise(p);
    end
  end

  task automatic step();
    @(negedge clk);

    // Release a pending reset at the falling edge, so the inputs of this cycle are taken
    if (release_pending) begin
      rst_ni = 1'b1;
      in_reset = 1'b0;
      release_pending = 1'b0;
    end
    drive_main();
    drive_corr();
    #1;
    observe();
    cycle++;
    if (cycle > CycleLimit) begin
      fail($sformatf("watchdog: %0d cycles", CycleLimit));
      $display("xts_dec: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_hf_xts_dec: stopped by the watchdog");
    end
  endtask

  // Run until every source is empty and every line is out, or stop early
  task automatic run_phase(string name, int main, int disc, int corr, longint stop_after = 0);
    longint start = cycle;
    longint start_main = main_seen;
    longint start_corr = corr_seen;
    int start_failed = failed;
    main_pct    = main;
    discard_pct = disc;
    corr_pct    = corr;
    last_output = cycle;
    $display("[%0d] %s: started", cycle, name);
    while (!(sources_empty() && nothing_in_flight())) begin
      step();
      if (stop_after > 0 && cycle - start >= stop_after) break;
      if (cycle - last_output > DrainLimit) begin
        fail($sformatf("%s: no output for %0d cycles", name, DrainLimit));
        break;
      end
    end
    $display("[%0d] %s: %0d main lines, %0d corrector lines in %0d cycles, %0d failures", cycle,
             name, main_seen - start_main, corr_seen - start_corr, cycle - start,
             failed - start_failed);
  endtask

  function automatic bit keys_closed();
    for (int id = 0; id < KeyIds; id++) if (key_open[id] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Reset asynchronously with lines in flight and noise on every input
  task automatic reset_in_flight(int cycles);
    int in_flight = main_flight.size() + corr_flight.size();
    $display("[%0d] reset with %0d lines in flight", cycle, in_flight);
    check(in_flight > 0, "reset: lines in flight");

    // Assert between the edges, so only an asynchronous reset clears the outputs in time
    @(posedge clk);
    #2;
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    dropped += longint'(in_flight) + longint'(corr_queue.size()) + longint'(corr_offered);
    main_dropped += longint'(main_flight.size());
    corr_dropped += longint'(corr_flight.size());
    main_flight.delete();
    corr_flight.delete();
    corr_queue.delete();
    main_queue.delete();
    corr_offered = 1'b0;
    random_left = 0;
    corr_only_left = 0;
    for (int s = 0; s < Ring; s++) discard_due[s] = 1'b0;
    for (int id = 0; id < KeyIds; id++) key_open[id] = 0;
    reset_ctx();
    repeat (cycles) step();
    release_pending = 1'b1;
  endtask

  // Hex digits of a fixture field, byte 0 first, into a vector with byte k at [8k+7:8k]
  function automatic bit hex_bytes(string text, int count, output logic [4095:0] value);
    value = '0;
    if (text.len() != 2 * count) return 1'b0;
    for (int k = 0; k < count; k++) value[8*k+:8] = 8'(text.substr(2 * k, 2 * k + 1).atohex());
    return 1'b1;
  endfunction

  // Hex number of any width
  function automatic logic [127:0] hex_value(string text);
    logic [127:0] value = '0;
    for (int i = 0; i < text.len(); i++) value = {value[123:0], 4'(text.substr(i, i).atohex())};
    return value;
  endfunction

  // Queue one line of a known answer vector, checking the model against the fixture too
  function automatic void queue_known(int vector, int id, aes_block_t t0, line_t cipher,
                                      line_t plain, int blocks);
    bit [511:0] model_plain;
    item_t item;
    int ctx;
    line_t mask = '0;
    for (int j = 0; j < blocks; j++) mask[128*j+:128] = '1;
    hf_model_xts_decrypt_t0(key1[id], t0, cipher, model_plain);
    check((model_plain & mask) == (plain & mask), $sformatf("model: IEEE 1619 vector %0d", vector));
    if (!take_ctx(t0, ctx)) begin
      fail("known answers: no free context");
      return;
    end
    item.key_id  = id;
    item.ctx     = ctx;
    item.cipher  = cipher;
    item.plain   = (plain & mask) | (line_t'(model_plain) & ~mask);
    item.discard = 1'b0;
    item.tag     = '0;
    item.entry   = 0;
    main_queue.push_back(item);
    known_lines++;
  endfunction

  // Read the IEEE 1619 vectors and queue every data unit as lines of four blocks. A 32-byte
  // unit fills blocks 0 and 1 of one line, and a 512-byte unit fills eight lines, line k starting
  // at T0 * alpha^(4k).
  function automatic int load_known(string path);
    int file;
    int vectors = 0;
    int vector = 0;
    string text, field, hex;
    aes_block_t k1, k2, dusn;
    logic [4095:0] ptx, ctx;
    int bytes;
    bit [127:0] t0, next;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while ($fgets(
        text, file
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if (text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
      field = "";
      hex   = "";
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == " ") begin
          field = text.substr(0, i - 1);
          hex   = text.substr(i + 1, text.len() - 1);
          break;
        end
      end
      if (field == "vector") vector = hex.atoi();
      else if (field == "key1") begin
        logic [4095:0] v;
        if (!hex_bytes(hex, 16, v)) fail($sformatf("%s: bad key1", path));
        k1 = v[127:0];
      end else if (field == "key2") begin
        logic [4095:0] v;
        if (!hex_bytes(hex, 16, v)) fail($sformatf("%s: bad key2", path));
        k2 = v[127:0];
      end else if (field == "dusn") dusn = hex_value(hex);
      else if (field == "ptx") begin
        bytes = hex.len() / 2;
        if (!hex_bytes(hex, bytes, ptx)) fail($sformatf("%s: bad ptx", path));
      end else if (field == "ctx") begin
        if (!hex_bytes(hex, bytes, ctx) || bytes % 16 != 0 || bytes > 512) begin
          fail($sformatf("%s: vector %0d does not fit whole blocks", path, vector));
          continue;
        end
        load_key(vector, k1, k2);
        hf_model_aes_encrypt(k2, dusn, t0);
        for (int first = 0; first < bytes / 16; first += 4) begin
          int blocks = (bytes / 16 - first) < 4 ? bytes / 16 - first : 4;
          line_t cipher = rng_line();
          line_t plain = '0;
          for (int j = 0; j < blocks; j++) begin
            cipher[128*j+:128] = ctx[128*(first+j)+:128];
            plain[128*j+:128]  = ptx[128*(first+j)+:128];
          end
          queue_known(vector, vector, t0, cipher, plain, blocks);
          for (int j = 0; j < 4; j++) begin
            hf_model_xts_mul_alpha(t0, next);
            t0 = next;
          end
        end
        vectors++;
      end else fail($sformatf("%s: unknown line %s", path, text));
    end
    $fclose(file);
    return vectors;
  endfunction

  initial begin
    automatic int seed = 1;
    automatic int lines = 6000;
    automatic string fixture_path = "dv/tests/fixtures/ieee1619_xts_aes128.txt";
    automatic int vectors;
    automatic real corr_rate;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lines=%d", lines));
    void'($value$plusargs("fixture=%s", fixture_path));
    rng = {32'(seed) ^ 32'h9e37_79b9, 32'h7f4a_7c15};
    $display("tb_hf_xts_dec: seed %0d, %0d random lines, discard stage %0d", seed, lines,
             DiscardStage);

    // Hold reset from the random start, with noise on the inputs
    rst_ni = 1'b0;
    in_reset = 1'b1;
    main_tag = '0;
    corr_tag = '0;
    last_key_id = 0;
    random_left = 0;
    corr_only_left = 0;
    corr_offered = 1'b0;
    for (int s = 0; s < Ring; s++) discard_due[s] = 1'b0;
    for (int id = 0; id < KeyIds; id++) key_open[id] = 0;
    reset_ctx();
    load_keys();
    repeat (4) step();
    release_pending = 1'b1;

    // Known answers back to back on the main path, then through the corrector path
    vectors = load_known(fixture_path);
    check(vectors > 0, $sformatf("known answers from %s", fixture_path));
    $display("tb_hf_xts_dec: %0d IEEE 1619 vectors in %0d lines", vectors, known_lines);
    run_phase("known answers", 100, 0, 0);
    void'(load_known(fixture_path));
    run_phase("known answers, corrector path", 100, 100, 100);

    // Random lines with a new key ID every cycle, discards and the corrector path at full rate
    load_keys();
    random_left = lines;
    corr_only_left = lines / 4;
    corr_offer_cycles = 0;
    corr_accepts = 0;
    run_phase("full rate", 100, 20, 100);
    corr_rate = real'(corr_accepts) / real'(corr_offer_cycles);
    $display("[%0d] corrector path took %0d lines in %0d offered cycles (%0.3f a cycle)", cycle,
             corr_accepts, corr_offer_cycles, corr_rate);
    check(corr_accepts > 0 && corr_rate > 0.24, "corrector path takes one line every 4 cycles");

    // Idle gaps on both paths, under new keys
    check(keys_closed(), "every line retired before the keys change");
    load_keys();
    random_left = lines / 2;
    corr_only_left = lines / 8;
    run_phase("sparse", 30, 30, 40);

    // Reset in mid-traffic, then traffic from the first cycle after it
    random_left = lines / 4;
    corr_only_left = lines / 8;
    run_phase("before reset", 100, 25, 100, 300);
    reset_in_flight(3);
    random_left = lines / 4;
    corr_only_left = lines / 8;
    run_phase("after reset", 100, 25, 100);

    check(keys_closed(), "every keyed line retired once");
    check(free_ctx.size() == Contexts, "every context returned");
    check(main_sent == main_seen + main_dropped, "main: every line sent came out or was reset");
    check(corr_sent == corr_seen + corr_dropped, "corr: every line taken came out or was reset");
    $display(
        "tb_hf_xts_dec: %0d main lines (%0d discarded), %0d corrector lines, %0d known answer lines, %0d dropped by reset",
        main_seen, main_discarded, corr_seen, known_lines, dropped);
    $display("tb_hf_xts_dec: main path %0d cycles, corrector path %0d cycles", main_latency,
             corr_latency);
    $display("xts_dec: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hf_xts_dec: %0d failures", failed);
    $finish;
  end

endmodule
