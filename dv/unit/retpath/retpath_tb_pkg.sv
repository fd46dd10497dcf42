// Return path testbench helpers

package retpath_tb_pkg;
  import hf_pkg::*;

  // Test generator state, xorshift64
  typedef struct {longint unsigned state;} rng_t;

  function automatic longint unsigned rng_next(ref rng_t rng);
    rng.state ^= rng.state << 13;
    rng.state ^= rng.state >> 7;
    rng.state ^= rng.state << 17;
    return rng.state;
  endfunction

  function automatic int unsigned rng_below(ref rng_t rng, input int unsigned bound);
    longint unsigned value;
    value = rng_next(rng);
    return int'(value % longint'(bound));
  endfunction

  function automatic bit rng_chance(ref rng_t rng, input int unsigned percent);
    return rng_below(rng, 100) < percent;
  endfunction

  function automatic logic [HF_DATA_W-1:0] rng_line(ref rng_t rng);
    logic [HF_DATA_W-1:0] line;
    for (int i = 0; i < HF_DATA_W / 64; i++) line[64*i+:64] = rng_next(rng);
    return line;
  endfunction

  // GF(2^8) product with polynomial 0x11D
  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = shifted[7] ? ((shifted << 1) ^ 8'h1d) : (shifted << 1);
    end
    return product;
  endfunction

  // Generator polynomial with roots alpha^0 to alpha^15, highest degree first
  function automatic void rs_generator(output logic [7:0] gen[17]);
    logic [7:0] root;
    logic [7:0] next [17];
    for (int i = 0; i < 17; i++) gen[i] = '0;
    gen[0] = 8'h01;
    root   = 8'h01;
    for (int j = 0; j < 16; j++) begin
      for (int i = 0; i < 17; i++) next[i] = gen[i];
      for (int i = 1; i <= j + 1; i++) next[i] = gen[i] ^ gf_mul(gen[i-1], root);
      for (int i = 0; i < 17; i++) gen[i] = next[i];
      root = gf_mul(root, 8'h02);
    end
  endfunction

  // Systematic RS(80,64) check bytes by long division
  function automatic logic [HF_CHECK_W-1:0] rs_encode(logic [HF_DATA_W-1:0] data);
    logic [7:0] gen[17];
    logic [7:0] rem[16];
    logic [7:0] feedback;
    logic [HF_CHECK_W-1:0] check;
    rs_generator(gen);
    for (int j = 0; j < 16; j++) rem[j] = '0;
    for (int i = 0; i < 64; i++) begin
      feedback = data[8*i+:8] ^ rem[0];
      for (int j = 0; j < 15; j++) rem[j] = rem[j+1] ^ gf_mul(feedback, gen[j+1]);
      rem[15] = gf_mul(feedback, gen[16]);
    end
    for (int j = 0; j < 16; j++) check[8*j+:8] = rem[j];
    return check;
  endfunction

  // Kinds of received line the testbench builds
  typedef enum int {
    LineClean,
    LinePoison,
    LineCorrupt,
    LineAxiErr
  } line_class_e;

  typedef struct {
    logic [HF_DATA_W-1:0]  wire_data;
    logic [HF_CHECK_W-1:0] wire_user;
    logic [1:0]            resp;
    hf_line_st_e           state;
    logic [HF_DATA_W-1:0]  data;
    logic                  failed_only;
  } line_t;

  // Build a stored line as memory returns it, with the state the buffer must report
  function automatic line_t build_line(ref rng_t rng, input hf_layout_t layout,
                                       input line_class_e kind);
    line_t line;
    logic [HF_CHECK_W-1:0] check;
    int unsigned flips;
    int unsigned pos;
    int unsigned dev;
    logic [7:0] pattern;
    logic [63:0] used;
    bit on_failed;

    line.data = rng_line(rng);
    line.resp = HF_AXI_OKAY;
    line.failed_only = 1'b0;
    check = rs_encode(line.data);
    if (kind == LinePoison) check ^= HF_POISON_MARK;
    line.wire_data = line.data;
    line.wire_user = check;
    dev = int'(layout.dev);

    // Place the spared group on device 9 and let the failed device return noise
    if (layout.mode == HF_LAYOUT_SPARED) begin
      if (dev < 8) begin
        line.wire_user[64+:64] = line.data[64*dev+:64];
        line.wire_data[64*dev+:64] = rng_next(rng);
      end else if (dev == 8) begin
        line.wire_user[64+:64] = check[63:0];
        line.wire_user[63:0]   = rng_next(rng);
      end else begin
        line.wire_user[64+:64] = rng_next(rng);
      end
    end

    unique case (kind)
      LineClean:  line.state = HF_LINE_CLEAN;
      LinePoison: line.state = HF_LINE_POISON;
      LineCorrupt: begin
        // At most four symbol errors besides any erased group, so the corrector fixes them
        line.state = HF_LINE_CORRECTED;
        flips = 1 + rng_below(rng, 4);
        used = '0;
        // Half the degraded lines are hit on the failed device's group only
        on_failed = layout.mode == HF_LAYOUT_DEGRADED && dev < 8 && rng_below(rng, 2) == 0;
        for (int i = 0; i < int'(flips); i++) begin
          // Hit distinct data bytes outside a spared group
          do
          pos = on_failed ? 8 * dev + rng_below(rng, 8) : rng_below(rng, 64);
          while (used[pos] || (layout.mode == HF_LAYOUT_SPARED && dev < 8 && pos / 8 == dev));
          used[pos] = 1'b1;
          pattern   = 8'(1 + rng_below(rng, 255));
          line.wire_data[8*pos+:8] ^= pattern;
        end
        // Corrections that all lie on the erased group of a degraded line
        line.failed_only = layout.mode == HF_LAYOUT_DEGRADED && dev < 8 &&
                           (used & ~(64'hff << (8 * dev))) == '0;
      end
      default: begin
        line.state = HF_LINE_UNCORR;
        line.resp  = HF_AXI_SLVERR;
      end
    endcase
    return line;
  endfunction

endpackage
