// GF(2^8) arithmetic

package hf_gf_pkg;

  localparam int unsigned GF_W = 8;
  localparam int unsigned GF_SIZE = 1 << GF_W;
  localparam int unsigned GF_ORDER = GF_SIZE - 1;

  // Field polynomial x^8 + x^4 + x^3 + x^2 + 1 without its top term
  localparam logic [GF_W-1:0] GF_POLY = 8'h1d;

  typedef logic [GF_W-1:0] gf_t;
  typedef gf_t [GF_SIZE-1:0] gf_table_t;

  // Multiply by alpha
  function automatic gf_t gf_xtime(gf_t a);
    return {a[GF_W-2:0], 1'b0} ^ (a[GF_W-1] ? GF_POLY : '0);
  endfunction

  // Multiply by shift and add, high bit of b first
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product;
    product = '0;
    for (int i = GF_W - 1; i >= 0; i--) begin
      product = gf_xtime(product) ^ (b[i] ? a : '0);
    end
    return product;
  endfunction

  // Powers of alpha, entry 255 wraps to 1
  function automatic gf_table_t gf_exp_table();
    gf_table_t table_exp;
    gf_t power;
    power = 8'h01;
    for (int unsigned e = 0; e < GF_SIZE; e++) begin
      table_exp[e] = power;
      power = gf_xtime(power);
    end
    return table_exp;
  endfunction

  // Discrete logarithm, entry 0 is unused and holds 0
  function automatic gf_table_t gf_log_table();
    gf_table_t table_log;
    gf_t power;
    table_log = '0;
    power = 8'h01;
    for (int unsigned e = 0; e < GF_ORDER; e++) begin
      table_log[power] = gf_t'(e);
      power = gf_xtime(power);
    end
    return table_log;
  endfunction

  localparam gf_table_t GF_EXP = gf_exp_table();
  localparam gf_table_t GF_LOG = gf_log_table();

  // Power of alpha, e = 255 gives 1
  function automatic gf_t gf_pow2(gf_t e);
    return GF_EXP[e];
  endfunction

  // Inverse through the log table, 0 maps to 0
  function automatic gf_t gf_inv(gf_t a);
    gf_t inv_log;
    inv_log = gf_t'(GF_ORDER) - GF_LOG[a];
    return (a == '0) ? '0 : GF_EXP[inv_log];
  endfunction

endpackage
