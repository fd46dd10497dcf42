// Scheduler testbench reference functions

package hf_sched_tb_pkg;
  import hf_pkg::*;

  typedef logic [7:0] byte_t;

  byte_t gf_exp[512];
  int unsigned gf_log[256];
  byte_t rs_gen[17];

  // Build GF(2^8) tables for polynomial 0x11D and the generator with roots alpha^0..alpha^15
  function automatic void rs_init();
    int unsigned value;
    byte_t next[17];
    value = 1;
    for (int unsigned i = 0; i < 255; i++) begin
      gf_exp[i] = byte_t'(value);
      gf_log[value] = i;
      value = value << 1;
      if (value >= 256) value = value ^ 'h11d;
    end
    for (int unsigned i = 255; i < 512; i++) gf_exp[i] = gf_exp[i-255];

    // Highest power first, as in reedsolo
    foreach (rs_gen[i]) rs_gen[i] = '0;
    rs_gen[0] = 8'd1;
    for (int unsigned root = 0; root < HF_CHECK_BYTES; root++) begin
      foreach (next[i]) next[i] = '0;
      for (int unsigned i = 0; i <= root; i++) begin
        next[i] ^= rs_gen[i];
        next[i+1] ^= gf_mul(rs_gen[i], gf_exp[root]);
      end
      rs_gen = next;
    end
  endfunction

  function automatic byte_t gf_mul(byte_t a, byte_t b);
    if (a == 0 || b == 0) return '0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  // Systematic RS(80,64) check bytes, data byte i is the coefficient of x^(79-i)
  function automatic logic [HF_CHECK_W-1:0] rs_check(logic [HF_DATA_W-1:0] data);
    byte_t message[HF_CODE_BYTES];
    logic [HF_CHECK_W-1:0] check;
    for (int unsigned i = 0; i < HF_CODE_BYTES; i++) begin
      message[i] = (i < HF_DATA_W / 8) ? data[8*i+:8] : '0;
    end
    for (int unsigned i = 0; i < HF_DATA_W / 8; i++) begin
      byte_t coef;
      coef = message[i];
      if (coef != 0) begin
        for (int unsigned j = 1; j <= HF_CHECK_BYTES; j++) begin
          message[i+j] ^= gf_mul(rs_gen[j], coef);
        end
      end
    end
    for (int unsigned j = 0; j < HF_CHECK_BYTES; j++) check[8*j+:8] = message[HF_DATA_W/8+j];
    return check;
  endfunction

  // Expected WUSER for a line, its poison and its layout
  function automatic logic [HF_CHECK_W-1:0] expected_user(logic [HF_DATA_W-1:0] data, logic poison,
                                                          hf_layout_t layout);
    logic [HF_CHECK_W-1:0] check;
    logic [HF_CHECK_W-1:0] user;
    check = rs_check(data);
    if (poison) check ^= HF_POISON_MARK;
    user = check;
    if (layout.mode == HF_LAYOUT_SPARED) begin
      if (layout.dev < 4'd8) user[64+:64] = data[64*layout.dev+:64];
      else if (layout.dev == 4'd8) user[64+:64] = check[0+:64];
    end
    return user;
  endfunction

  // Expected layout from the rank state: spared below the watermark, and in the window of
  // window_lines lines from it where the bit of the line's remainder is set
  function automatic hf_layout_t expected_layout(hf_rank_state_t rank,
                                                 logic [HF_SUB_LINE_W-1:0] line,
                                                 int unsigned window_lines);
    hf_layout_t layout;
    longint offset;
    int unsigned bit_index;
    bit published;
    layout = '0;
    offset = longint'(line[HF_RANK_LINE_W-1:0]) - longint'(rank.watermark);
    bit_index = int'(longint'(line[HF_RANK_LINE_W-1:0]) % longint'(window_lines));
    published = offset >= 0 && offset < longint'(window_lines) &&
        rank.window[$clog2(HF_SPARE_WINDOW_W)'(bit_index)];
    if (rank.failed) begin
      layout.dev = rank.dev;
      layout.mode = (rank.spared || offset < 0 || published) ? HF_LAYOUT_SPARED :
          HF_LAYOUT_DEGRADED;
    end
    return layout;
  endfunction

endpackage
