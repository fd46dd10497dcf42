// Corrector field arithmetic and tables

package hf_corr_pkg;

  import hf_gf_pkg::*;

  // Decoder sizes
  localparam int unsigned CORR_SYMS = 16;
  localparam int unsigned CORR_POSITIONS = 80;
  localparam int unsigned CORR_GROUPS = 10;
  localparam int unsigned CORR_GROUP_BYTES = 8;
  localparam int unsigned CORR_ERASED_GROUP_SPARED = 9;
  localparam int unsigned CORR_LOC_TERMS = 13;
  localparam int unsigned CORR_EVAL_TERMS = 12;
  localparam int unsigned CORR_LEN_W = 5;
  localparam int unsigned CORR_MAX_LEN_NORMAL = 8;
  localparam int unsigned CORR_MAX_LEN_ERASURE = 12;

  // Chien search
  localparam int unsigned CORR_LANES = 20;
  localparam int unsigned CORR_CHUNKS = CORR_POSITIONS / CORR_LANES;
  // Byte i sits at X = alpha^(79-i) and is searched at X^-1 = alpha^(i+176)
  localparam int unsigned CORR_FIRST_EXP = GF_ORDER - (CORR_POSITIONS - 1);

  typedef gf_t [CORR_SYMS-1:0] syn_t;
  typedef gf_t [CORR_LOC_TERMS-1:0] loc_t;
  typedef gf_t [CORR_EVAL_TERMS-1:0] eval_t;
  typedef gf_t [CORR_GROUPS-1:0][CORR_GROUP_BYTES:0] erasure_table_t;

  // Multiply as a flat AND-XOR network, product terms first, then the reduction.
  // The simulator keeps it a called function, because inlining its thousands of uses gives each
  // subchannel instance its own copy of the model code.
  function automatic gf_t gf_mul_flat(gf_t a, gf_t b);
    /*verilator no_inline_task*/
    logic [2*GF_W-2:0] product;
    gf_t result;
    product = '0;
    for (int unsigned k = 0; k < GF_W; k++) begin
      product ^= (2 * GF_W - 1)'({GF_W{a[k]}} & b) << k;
    end
    result = product[GF_W-1:0];
    for (int unsigned m = GF_W; m < 2 * GF_W - 1; m++) begin
      result ^= {GF_W{product[m]}} & GF_EXP[m];
    end
    return result;
  endfunction

  // Power of alpha for any exponent
  function automatic gf_t gf_alpha(int unsigned e);
    return GF_EXP[e%GF_ORDER];
  endfunction

  // Inverse table, 0 maps to 0
  function automatic gf_table_t gf_inv_table();
    gf_table_t table_inv;
    table_inv = '0;
    for (int unsigned a = 1; a < GF_SIZE; a++) begin
      table_inv[a] = GF_EXP[(GF_ORDER-int'(GF_LOG[a]))%GF_ORDER];
    end
    return table_inv;
  endfunction

  localparam gf_table_t GF_INV = gf_inv_table();

  // Erasure locator of each group, the product of (1 + X x) over its eight bytes
  function automatic erasure_table_t erasure_locators();
    erasure_table_t locators;
    gf_t [CORR_GROUP_BYTES:0] poly;
    for (int unsigned g = 0; g < CORR_GROUPS; g++) begin
      poly = '0;
      poly[0] = 8'h01;
      for (int unsigned b = 0; b < CORR_GROUP_BYTES; b++) begin
        for (int k = int'(b) + 1; k > 0; k--) begin
          poly[k] ^= gf_mul(poly[k-1], gf_alpha(CORR_POSITIONS - 1 - (g * CORR_GROUP_BYTES + b)));
        end
      end
      locators[g] = poly;
    end
    return locators;
  endfunction

  localparam erasure_table_t CORR_ERASURE_LOC = erasure_locators();

endpackage
