// AES-128 round functions

package hf_aes_pkg;

  localparam int unsigned AES_BLOCK_W = 128;
  localparam int unsigned AES_WORD_W = 32;
  localparam int unsigned AES_BYTE_W = 8;
  localparam int unsigned AES_BLOCK_BYTES = AES_BLOCK_W / AES_BYTE_W;
  localparam int unsigned AES_BLOCK_WORDS = AES_BLOCK_W / AES_WORD_W;
  localparam int unsigned AES_WORD_BYTES = AES_WORD_W / AES_BYTE_W;
  localparam int unsigned AES_ROUNDS = 10;

  // Pipeline pieces
  // Every round is two pieces, its head up to the S-box cut and its tail. The first stage adds
  // the cipher key and runs round 1, and each further stage runs three pieces, so a stage holds
  // one and a half rounds.
  localparam int unsigned AES_PIECES = 2 * AES_ROUNDS;
  localparam int unsigned AES_FIRST_STAGE_PIECES = 2;
  localparam int unsigned AES_STAGE_PIECES = 3;
  localparam int unsigned AES_STAGES = 1 + (AES_PIECES - AES_FIRST_STAGE_PIECES) / AES_STAGE_PIECES;

  // Cycles from a block in to its result out
  localparam int unsigned AES_LATENCY = AES_STAGES;

  // Byte k of a block sits at bits [8k+7:8k], byte 0 first in FIPS 197 order
  typedef logic [AES_BLOCK_W-1:0] aes_block_t;
  typedef logic [AES_WORD_W-1:0] aes_word_t;
  typedef logic [AES_BYTE_W-1:0] aes_byte_t;

  // Round constants of FIPS 197 section 5.2, index 0 unused
  localparam aes_byte_t [AES_ROUNDS:0] AES_RCON = {
    8'h36, 8'h1b, 8'h80, 8'h40, 8'h20, 8'h10, 8'h08, 8'h04, 8'h02, 8'h01, 8'h00
  };

  // Multiply by x modulo x^8 + x^4 + x^3 + x + 1 (FIPS 197 section 4.2.1)
  function automatic aes_byte_t xtime(aes_byte_t a);
    return {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
  endfunction

  // S-box circuit
  //
  // The S-box is built on the depth-16 circuit of Boyar and Peralta, "A depth-16 circuit for the
  // AES S-box" (IACR ePrint 2011/332). Its middle part and its forward bottom linear layer are
  // typed in with the names of the paper, U0 being the most significant bit of the input byte and
  // S0 that of the output. The forward top layer forms the same signals T1 to T27 as the paper,
  // but each from the input bits in one XOR layer of up to six terms, which is one gate level
  // shorter. The inverse S-box shares the middle part. Its top layer forms the middle inputs from
  // the byte after the inverse affine map, and its bottom layer takes the field inverse back out
  // of the forward bottom layer, each as one XOR layer of up to six and twelve terms.

  // Inputs of the middle part
  typedef struct packed {
    logic t1;
    logic t2;
    logic t3;
    logic t4;
    logic t6;
    logic t8;
    logic t9;
    logic t10;
    logic t13;
    logic t14;
    logic t15;
    logic t16;
    logic t17;
    logic t19;
    logic t20;
    logic t22;
    logic t23;
    logic t24;
    logic t25;
    logic t26;
    logic t27;
    logic d;
  } sbox_top_t;

  // Products m46 to m63 of the middle part
  typedef logic [63:46] sbox_products_t;

  // Forward top layer, each output as one XOR layer of the input bits
  function automatic sbox_top_t sbox_top(aes_byte_t x);
    sbox_top_t top;
    top.t1  = x[7] ^ x[4];
    top.t2  = x[7] ^ x[2];
    top.t3  = x[7] ^ x[1];
    top.t4  = x[4] ^ x[2];
    top.t6  = ^{x[7], x[4], x[3], x[1]};
    top.t8  = ^{x[7], x[4], x[3], x[1], x[0]};
    top.t9  = ^{x[6], x[5], x[0]};
    top.t10 = ^{x[7], x[6], x[5], x[4], x[3], x[1]};
    top.t13 = ^{x[7], x[4], x[2], x[1]};
    top.t14 = ^{x[7], x[6], x[4], x[3], x[2], x[1]};
    top.t15 = ^{x[6], x[3], x[2], x[1]};
    top.t16 = ^{x[5], x[3], x[2], x[1]};
    top.t17 = ^{x[6], x[3], x[2], x[1], x[0]};
    top.t19 = ^{x[6], x[5], x[4], x[0]};
    top.t20 = ^{x[7], x[6], x[5], x[0]};
    top.t22 = ^{x[6], x[5], x[1], x[0]};
    top.t23 = ^{x[7], x[6], x[5], x[2], x[1], x[0]};
    top.t24 = ^{x[6], x[5], x[4], x[3], x[2], x[1]};
    top.t25 = ^{x[7], x[5], x[3], x[2], x[1]};
    top.t26 = ^{x[7], x[5], x[3], x[2]};
    top.t27 = ^{x[7], x[5], x[4], x[2]};
    top.d   = x[0];
    return top;
  endfunction

  // Inverse top layer, the inverse affine map of FIPS 197 section 5.3.2 folded in
  function automatic sbox_top_t inv_sbox_top(aes_byte_t x);
    sbox_top_t top;
    top.t1  = x[4] ^ x[3];
    top.t2  = ~(x[7] ^ x[6]);
    top.t3  = ^{x[4], x[3], x[1], x[0]};
    top.t4  = ~^{x[7], x[6], x[4], x[3]};
    top.t6  = ^{x[6], x[5], x[4], x[2]};
    top.t8  = ~^{x[7], x[6], x[4]};
    top.t9  = ~^{x[4], x[3], x[0]};
    top.t10 = ^{x[7], x[6], x[3], x[0]};
    top.t13 = ~^{x[7], x[6], x[1], x[0]};
    top.t14 = ~^{x[7], x[6], x[3], x[2], x[1], x[0]};
    top.t15 = ~^{x[7], x[6], x[4], x[2], x[1], x[0]};
    top.t16 = ~^{x[6], x[5], x[3], x[1]};
    top.t17 = ^{x[6], x[5], x[4], x[1], x[0]};
    top.t19 = ~^{x[6], x[4], x[1], x[0]};
    top.t20 = ~^{x[6], x[3], x[1], x[0]};
    top.t22 = ~(x[6] ^ x[4]);
    top.t23 = x[7] ^ x[4];
    top.t24 = ~(x[3] ^ x[0]);
    top.t25 = ~^{x[5], x[4], x[3]};
    top.t26 = ~^{x[6], x[5], x[4], x[0]};
    top.t27 = ~^{x[4], x[3], x[2], x[1]};
    top.d   = ~^{x[7], x[5], x[2]};
    return top;
  endfunction

  // Signals m37 to m40 of the middle part, where a pipeline register can cut the S-box
  // A register at the cut holds these four and the S-box input byte. The stage after it forms
  // the top layer again from the byte, beside m41 to m45, because only the last products need it.
  typedef logic [40:37] sbox_cut_t;

  // Shared middle part, the inversion in GF(2^8), up to the cut
  function automatic sbox_cut_t sbox_middle_head(sbox_top_t top);
    sbox_cut_t cut;
    logic m1, m2, m3, m4, m5, m6, m7, m8, m9, m10, m11, m12, m13, m14, m15, m16, m17, m18, m19;
    logic m20, m21, m22, m23, m24, m25, m26, m27, m28, m29, m30, m31, m32, m33, m34, m35, m36;

    m1 = top.t13 & top.t6;
    m2 = top.t23 & top.t8;
    m3 = top.t14 ^ m1;
    m4 = top.t19 & top.d;
    m5 = m4 ^ m1;
    m6 = top.t3 & top.t16;
    m7 = top.t22 & top.t9;
    m8 = top.t26 ^ m6;
    m9 = top.t20 & top.t17;
    m10 = m9 ^ m6;
    m11 = top.t1 & top.t15;
    m12 = top.t4 & top.t27;
    m13 = m12 ^ m11;
    m14 = top.t2 & top.t10;
    m15 = m14 ^ m11;
    m16 = m3 ^ m2;
    m17 = m5 ^ top.t24;
    m18 = m8 ^ m7;
    m19 = m10 ^ m15;
    m20 = m16 ^ m13;
    m21 = m17 ^ m15;
    m22 = m18 ^ m13;
    m23 = m19 ^ top.t25;
    m24 = m22 ^ m23;
    m25 = m22 & m20;
    m26 = m21 ^ m25;
    m27 = m20 ^ m21;
    m28 = m23 ^ m25;
    m29 = m28 & m27;
    m30 = m26 & m24;
    m31 = m20 & m23;
    m32 = m27 & m31;
    m33 = m27 ^ m25;
    m34 = m21 & m22;
    m35 = m24 & m34;
    m36 = m24 ^ m25;
    cut[37] = m21 ^ m29;
    cut[38] = m32 ^ m33;
    cut[39] = m23 ^ m30;
    cut[40] = m35 ^ m36;
    return cut;
  endfunction

  // Rest of the middle part, from the cut to the products
  // The products take 18 of the 22 top layer signals, and the other four go unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sbox_products_t sbox_middle_tail(sbox_top_t top, sbox_cut_t cut);
    /* verilator lint_on UNUSEDSIGNAL */
    sbox_products_t m;
    logic m37, m38, m39, m40, m41, m42, m43, m44, m45;

    {m40, m39, m38, m37} = cut;
    m41 = m38 ^ m40;
    m42 = m37 ^ m39;
    m43 = m37 ^ m38;
    m44 = m39 ^ m40;
    m45 = m42 ^ m41;
    m[46] = m44 & top.t6;
    m[47] = m40 & top.t8;
    m[48] = m39 & top.d;
    m[49] = m43 & top.t16;
    m[50] = m38 & top.t9;
    m[51] = m37 & top.t17;
    m[52] = m42 & top.t15;
    m[53] = m45 & top.t27;
    m[54] = m41 & top.t10;
    m[55] = m44 & top.t13;
    m[56] = m40 & top.t23;
    m[57] = m39 & top.t19;
    m[58] = m43 & top.t3;
    m[59] = m38 & top.t22;
    m[60] = m37 & top.t20;
    m[61] = m42 & top.t1;
    m[62] = m45 & top.t4;
    m[63] = m41 & top.t2;
    return m;
  endfunction

  // Forward bottom layer
  function automatic aes_byte_t sbox_bottom(sbox_products_t m);
    logic l0, l1, l2, l3, l4, l5, l6, l7, l8, l9, l10, l11, l12, l13, l14;
    logic l15, l16, l17, l18, l19, l20, l21, l22, l23, l24, l25, l26, l27, l28, l29;
    logic s0, s1, s2, s3, s4, s5, s6, s7;

    l0  = m[61] ^ m[62];
    l1  = m[50] ^ m[56];
    l2  = m[46] ^ m[48];
    l3  = m[47] ^ m[55];
    l4  = m[54] ^ m[58];
    l5  = m[49] ^ m[61];
    l6  = m[62] ^ l5;
    l7  = m[46] ^ l3;
    l8  = m[51] ^ m[59];
    l9  = m[52] ^ m[53];
    l10 = m[53] ^ l4;
    l11 = m[60] ^ l2;
    l12 = m[48] ^ m[51];
    l13 = m[50] ^ l0;
    l14 = m[52] ^ m[61];
    l15 = m[55] ^ l1;
    l16 = m[56] ^ l0;
    l17 = m[57] ^ l1;
    l18 = m[58] ^ l8;
    l19 = m[63] ^ l4;
    l20 = l0 ^ l1;
    l21 = l1 ^ l7;
    l22 = l3 ^ l12;
    l23 = l18 ^ l2;
    l24 = l15 ^ l9;
    l25 = l6 ^ l10;
    l26 = l7 ^ l9;
    l27 = l8 ^ l10;
    l28 = l11 ^ l14;
    l29 = l11 ^ l17;
    s0  = l6 ^ l24;
    s1  = ~(l16 ^ l26);
    s2  = ~(l19 ^ l28);
    s3  = l6 ^ l21;
    s4  = l20 ^ l22;
    s5  = l25 ^ l29;
    s6  = ~(l13 ^ l27);
    s7  = ~(l6 ^ l23);
    return {s0, s1, s2, s3, s4, s5, s6, s7};
  endfunction

  // Inverse bottom layer, the field inverse in FIPS 197 bit order
  // A round key byte can be added in the same XOR layer, which costs no gate level.
  function automatic aes_byte_t inv_sbox_bottom(sbox_products_t m, aes_byte_t key);
    aes_byte_t y;
    y[0] = ^{m[55], m[57], m[61], m[63], key[0]};
    y[1] = ^{m[49], m[50], m[52], m[53], m[58], m[59], m[61], m[62], key[1]};
    y[2] = ^{m[46], m[47], m[50], m[51], m[52], m[54], m[58], m[59], m[61], m[62], key[2]};
    y[3] = ^{
      m[46], m[48], m[50], m[51], m[52], m[53], m[56], m[57], m[58], m[59], m[61], m[63], key[3]
    };
    y[4] = ^{m[46], m[48], m[52], m[54], m[58], m[59], m[61], m[62], key[4]};
    y[5] = ^{
      m[47], m[48], m[49], m[50], m[52], m[54], m[56], m[57], m[58], m[60], m[61], m[62], key[5]
    };
    y[6] = ^{
      m[47], m[48], m[49], m[50], m[52], m[54], m[55], m[56], m[59], m[60], m[61], m[63], key[6]
    };
    y[7] = ^{m[49], m[51], m[52], m[54], m[58], m[59], m[61], m[62], key[7]};
    return y;
  endfunction

  // Block steps

  function automatic aes_byte_t block_byte(aes_block_t block, int unsigned row,
                                           int unsigned column);
    return block[AES_BYTE_W*(row+AES_WORD_BYTES*column)+:AES_BYTE_W];
  endfunction

  // Rotate row r left by r columns, FIPS 197 section 5.1.2
  function automatic aes_block_t shift_rows(aes_block_t block);
    aes_block_t result;
    for (int unsigned c = 0; c < AES_BLOCK_WORDS; c++) begin
      for (int unsigned r = 0; r < AES_WORD_BYTES; r++) begin
        result[AES_BYTE_W*(r+AES_WORD_BYTES*c)+:AES_BYTE_W] =
            block_byte(block, r, (c + r) % AES_BLOCK_WORDS);
      end
    end
    return result;
  endfunction

  // Rotate row r right by r columns, FIPS 197 section 5.3.1
  function automatic aes_block_t inv_shift_rows(aes_block_t block);
    aes_block_t result;
    for (int unsigned c = 0; c < AES_BLOCK_WORDS; c++) begin
      for (int unsigned r = 0; r < AES_WORD_BYTES; r++) begin
        result[AES_BYTE_W*(r+AES_WORD_BYTES*c)+:AES_BYTE_W] =
            block_byte(block, r, (c + AES_BLOCK_WORDS - r) % AES_BLOCK_WORDS);
      end
    end
    return result;
  endfunction

  // Multiply a byte by a constant, FIPS 197 section 4.2
  function automatic aes_byte_t gf_mul_const(aes_byte_t a, aes_byte_t constant);
    aes_byte_t product;
    aes_byte_t power;
    product = '0;
    power   = a;
    for (int unsigned i = 0; i < AES_BYTE_W; i++) begin
      if (constant[i]) product ^= power;
      power = xtime(power);
    end
    return product;
  endfunction

  typedef logic [AES_WORD_W-1:0][AES_WORD_W-1:0] aes_word_matrix_t;
  typedef aes_byte_t [AES_WORD_BYTES-1:0] aes_mix_coefficients_t;

  // Rows of a column mix, row i selecting the column bits whose sum is output bit i. Output byte
  // r takes input byte r + d times coefficient d.
  function automatic aes_word_matrix_t mix_matrix(aes_mix_coefficients_t coefficients);
    aes_word_matrix_t matrix;
    aes_word_t image;
    aes_byte_t input_byte;
    matrix = '0;
    for (int unsigned j = 0; j < AES_WORD_W; j++) begin
      input_byte = aes_byte_t'(1 << (j % AES_BYTE_W));
      for (int unsigned r = 0; r < AES_WORD_BYTES; r++) begin
        image[AES_BYTE_W*r+:AES_BYTE_W] =
            gf_mul_const(input_byte, coefficients[(j/AES_BYTE_W+AES_WORD_BYTES-r)%AES_WORD_BYTES]);
      end
      for (int unsigned i = 0; i < AES_WORD_W; i++) matrix[i][j] = image[i];
    end
    return matrix;
  endfunction

  // Column polynomials of FIPS 197 sections 5.1.3 and 5.3.3
  localparam aes_word_matrix_t AES_MIX_MATRIX = mix_matrix({8'h01, 8'h01, 8'h03, 8'h02});
  localparam aes_word_matrix_t AES_INV_MIX_MATRIX = mix_matrix({8'h09, 8'h0d, 8'h0b, 8'h0e});

  // MixColumns and AddRoundKey of one column
  // Every output bit is one XOR layer of up to seven column bits and its key bit, which is one
  // gate level less than the product through xtime followed by the key addition.
  function automatic aes_word_t mix_column_add(aes_word_t column, aes_word_t key);
    aes_word_t result;
    for (int unsigned i = 0; i < AES_WORD_W; i++) begin
      result[i] = ^{column & AES_MIX_MATRIX[i], key[i]};
    end
    return result;
  endfunction

  // Multiply a column by {0b}x^3 + {0d}x^2 + {09}x + {0e}
  // Every output bit is one XOR layer of up to 19 input bits. The product through xtime takes
  // about two gate levels more, which the decryption stage cannot afford.
  function automatic aes_word_t inv_mix_column(aes_word_t column);
    aes_word_t result;
    for (int unsigned i = 0; i < AES_WORD_W; i++) result[i] = ^(column & AES_INV_MIX_MATRIX[i]);
    return result;
  endfunction

  function automatic aes_block_t mix_columns_add(aes_block_t block, aes_block_t key);
    aes_block_t result;
    for (int unsigned c = 0; c < AES_BLOCK_WORDS; c++) begin
      result[AES_WORD_W*c+:AES_WORD_W] =
          mix_column_add(block[AES_WORD_W*c+:AES_WORD_W], key[AES_WORD_W*c+:AES_WORD_W]);
    end
    return result;
  endfunction

  function automatic aes_block_t inv_mix_columns(aes_block_t block);
    aes_block_t result;
    for (int unsigned c = 0; c < AES_BLOCK_WORDS; c++) begin
      result[AES_WORD_W*c+:AES_WORD_W] = inv_mix_column(block[AES_WORD_W*c+:AES_WORD_W]);
    end
    return result;
  endfunction

  // Round pieces

  typedef sbox_cut_t [AES_BLOCK_BYTES-1:0] aes_block_cut_t;
  typedef sbox_cut_t [AES_WORD_BYTES-1:0] aes_word_cut_t;

  // Data between pieces, a block after a whole round, or a shifted block and its S-box cut
  typedef struct packed {
    aes_block_t     block;
    aes_block_cut_t cut;
  } aes_state_t;

  // Key between pieces, a round key and the S-box cut of the next key step
  typedef struct packed {
    aes_block_t    key;
    aes_word_cut_t cut;
  } aes_key_state_t;

  // Apply ShiftRows and the S-boxes up to the cut
  function automatic aes_state_t enc_round_head(aes_block_t block);
    aes_state_t state;
    state.block = shift_rows(block);
    for (int unsigned k = 0; k < AES_BLOCK_BYTES; k++) begin
      state.cut[k] = sbox_middle_head(sbox_top(state.block[AES_BYTE_W*k+:AES_BYTE_W]));
    end
    return state;
  endfunction

  // Finish SubBytes, then MixColumns unless in the final round, and AddRoundKey
  function automatic aes_block_t enc_round_tail(aes_state_t state, aes_block_t key,
                                                bit final_round);
    aes_block_t substituted;
    for (int unsigned k = 0; k < AES_BLOCK_BYTES; k++) begin
      substituted[AES_BYTE_W*k+:AES_BYTE_W] = sbox_bottom(
          sbox_middle_tail(sbox_top(state.block[AES_BYTE_W*k+:AES_BYTE_W]), state.cut[k]));
    end
    return final_round ? substituted ^ key : mix_columns_add(substituted, key);
  endfunction

  // Apply InvShiftRows and the inverse S-boxes up to the cut
  function automatic aes_state_t dec_round_head(aes_block_t block);
    aes_state_t state;
    state.block = inv_shift_rows(block);
    for (int unsigned k = 0; k < AES_BLOCK_BYTES; k++) begin
      state.cut[k] = sbox_middle_head(inv_sbox_top(state.block[AES_BYTE_W*k+:AES_BYTE_W]));
    end
    return state;
  endfunction

  // Finish InvSubBytes, then AddRoundKey, and InvMixColumns unless in the final round
  function automatic aes_block_t dec_round_tail(aes_state_t state, aes_block_t key,
                                                bit final_round);
    aes_block_t keyed;
    for (int unsigned k = 0; k < AES_BLOCK_BYTES; k++) begin
      keyed[AES_BYTE_W*k+:AES_BYTE_W] = inv_sbox_bottom(
          sbox_middle_tail(
              inv_sbox_top(state.block[AES_BYTE_W*k+:AES_BYTE_W]), state.cut[k]
          ),
          key[AES_BYTE_W*k+:AES_BYTE_W]
      );
    end
    return final_round ? keyed : inv_mix_columns(keyed);
  endfunction

  // Key expansion

  function automatic aes_word_t key_word(aes_block_t key, int unsigned index);
    return key[AES_WORD_W*index+:AES_WORD_W];
  endfunction

  // Word that a forward step passes through SubWord(RotWord()), FIPS 197 section 5.2
  function automatic aes_word_t key_core_input(aes_block_t key);
    return key_word(key, 3);
  endfunction

  // Word that a backward step passes through SubWord(RotWord())
  function automatic aes_word_t key_back_core_input(aes_block_t key);
    return key_word(key, 3) ^ key_word(key, 2);
  endfunction

  // Run the S-boxes of SubWord(RotWord(word)) up to the cut
  function automatic aes_word_cut_t key_core_head(aes_word_t word);
    aes_byte_t [AES_WORD_BYTES-1:0] a;
    aes_word_cut_t cut;
    a = word;
    for (int unsigned r = 0; r < AES_WORD_BYTES; r++) begin
      cut[r] = sbox_middle_head(sbox_top(a[(r+1)%AES_WORD_BYTES]));
    end
    return cut;
  endfunction

  // Finish SubWord(RotWord(word)) and add Rcon
  function automatic aes_word_t key_core_tail(aes_word_t word, aes_word_cut_t cut, aes_byte_t rcon);
    aes_byte_t [AES_WORD_BYTES-1:0] a;
    aes_byte_t [AES_WORD_BYTES-1:0] b;
    a = word;
    for (int unsigned r = 0; r < AES_WORD_BYTES; r++) begin
      b[r] = sbox_bottom(sbox_middle_tail(sbox_top(a[(r+1)%AES_WORD_BYTES]), cut[r]));
    end
    b[0] ^= rcon;
    return b;
  endfunction

  // Step from round key i-1 to round key i, core being the finished core of round key i-1
  // with AES_RCON[i]
  function automatic aes_block_t key_step(aes_block_t key, aes_word_t core);
    aes_word_t [AES_BLOCK_WORDS-1:0] w;
    aes_word_t [AES_BLOCK_WORDS-1:0] next;
    w = key;

    // Fold the old words first, because the S-box output arrives last
    next[0] = w[0] ^ core;
    next[1] = (w[0] ^ w[1]) ^ core;
    next[2] = (w[0] ^ w[1] ^ w[2]) ^ core;
    next[3] = (w[0] ^ w[1] ^ w[2] ^ w[3]) ^ core;
    return next;
  endfunction

  // Step from round key i-1 to round key i in one piece, for units that expand a key over cycles
  function automatic aes_block_t key_expand(aes_block_t key, aes_byte_t rcon);
    aes_word_t word;
    word = key_core_input(key);
    return key_step(key, key_core_tail(word, key_core_head(word), rcon));
  endfunction

  // Step back from round key i to round key i-1, core being the finished backward core of
  // round key i with AES_RCON[i]
  function automatic aes_block_t key_step_back(aes_block_t key, aes_word_t core);
    aes_word_t [AES_BLOCK_WORDS-1:0] w;
    aes_word_t [AES_BLOCK_WORDS-1:0] prev;
    w = key;
    prev[3] = w[3] ^ w[2];
    prev[2] = w[2] ^ w[1];
    prev[1] = w[1] ^ w[0];
    prev[0] = w[0] ^ core;
    return prev;
  endfunction

endpackage
