// Inversion-free Berlekamp-Massey unit

module hf_corr_bm
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
#(
    parameter int unsigned IdW = 4
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Line to solve
    input  logic                 load_i,
    output logic                 idle_o,
    input  syn_t                 load_syn_i,
    input  hf_layout_t           load_layout_i,
    input  logic       [IdW-1:0] load_id_i,

    // Locator, held until taken
    output logic                        done_o,
    input  logic                        take_i,
    output loc_t                        out_lambda_o,
    output logic       [CORR_LEN_W-1:0] out_length_o,
    output logic                        out_fail_o,
    output syn_t                        out_syn_o,
    output hf_layout_t                  out_layout_o,
    output logic       [       IdW-1:0] out_id_o
);

  localparam int unsigned StepW = $clog2(CORR_SYMS);
  localparam int unsigned CmpW = CORR_LEN_W + 1;
  localparam logic [StepW-1:0] LastStep = StepW'(CORR_SYMS - 1);
  localparam int unsigned Erasures = CORR_GROUP_BYTES;

  logic busy_q;
  logic done_q;
  logic [StepW-1:0] step_q;
  loc_t lambda_q;
  loc_t prev_q;
  gf_t gamma_q;
  logic [CORR_LEN_W-1:0] length_q;
  // Syndromes lined up against the locator terms, window[i] = S(step - i)
  loc_t window_q;
  syn_t syn_q;
  hf_layout_t layout_q;
  logic [IdW-1:0] id_q;

  logic load_erased;
  logic [HF_DEV_W-1:0] load_group;
  loc_t load_lambda;
  loc_t load_prev;
  gf_t load_gamma;
  logic [CORR_LEN_W-1:0] load_length;
  logic [StepW-1:0] load_step;
  loc_t load_window;

  logic erased;
  logic step_en;
  gf_t delta;
  loc_t lambda_d;
  loc_t prev_d;
  gf_t gamma_d;
  logic [CORR_LEN_W-1:0] length_d;
  logic [CmpW-1:0] step_ext;
  logic [CmpW-1:0] erased_ext;
  logic grow;
  loc_t window_d;

  // Start from the erasure locator, or from the state after step 0
  assign load_erased = load_layout_i.mode != HF_LAYOUT_NORMAL;
  assign load_group  = (load_layout_i.mode == HF_LAYOUT_SPARED) ?
                       HF_DEV_W'(CORR_ERASED_GROUP_SPARED) : load_layout_i.dev;

  always_comb begin
    load_lambda = '0;
    load_prev   = '0;
    load_gamma  = 8'h01;
    load_length = '0;
    load_step   = StepW'(1);
    load_window = '0;
    if (load_erased) begin
      for (int unsigned g = 0; g < CORR_GROUPS; g++) begin
        if (load_group == HF_DEV_W'(g)) begin
          for (int unsigned k = 0; k <= Erasures; k++) begin
            load_lambda[k] = CORR_ERASURE_LOC[g][k];
            load_prev[k]   = CORR_ERASURE_LOC[g][k];
          end
        end
      end
      load_length = CORR_LEN_W'(Erasures);
      load_step   = StepW'(Erasures);
      for (int unsigned i = 0; i <= Erasures; i++) load_window[i] = load_syn_i[Erasures-i];
    end else begin
      load_lambda[0] = 8'h01;
      if (load_syn_i[0] != '0) begin
        load_lambda[1] = load_syn_i[0];
        load_prev[0]   = 8'h01;
        load_gamma     = load_syn_i[0];
        load_length    = CORR_LEN_W'(1);
      end else begin
        load_prev[1] = 8'h01;
      end
      load_window[0] = load_syn_i[1];
      load_window[1] = load_syn_i[0];
    end
  end

  // Discrepancy of the current step
  assign erased  = layout_q.mode != HF_LAYOUT_NORMAL;
  assign step_en = busy_q && !done_q;

  always_comb begin
    delta = '0;
    for (int unsigned i = 0; i < CORR_LOC_TERMS; i++)
    delta ^= gf_mul_flat(lambda_q[i], window_q[i]);
  end

  // Update the locator without inversion, gamma * lambda + delta * x * prev
  always_comb begin
    for (int unsigned i = 0; i < CORR_LOC_TERMS; i++) begin
      lambda_d[i] = gf_mul_flat(gamma_q, lambda_q[i]);
      if (i > 0) lambda_d[i] ^= gf_mul_flat(delta, prev_q[i-1]);
    end
  end

  // Lengthen the register when the discrepancy calls for it
  assign step_ext   = CmpW'(step_q);
  assign erased_ext = erased ? CmpW'(Erasures) : '0;
  assign grow       = delta != '0 && {length_q, 1'b0} <= step_ext + erased_ext;

  always_comb begin
    if (grow) begin
      prev_d   = lambda_q;
      gamma_d  = delta;
      length_d = CORR_LEN_W'(step_ext + erased_ext + CmpW'(1) - CmpW'(length_q));
    end else begin
      prev_d   = {prev_q[CORR_LOC_TERMS-2:0], 8'h00};
      gamma_d  = gamma_q;
      length_d = length_q;
    end
  end

  // Slide the syndrome window by one
  always_comb begin
    window_d = {window_q[CORR_LOC_TERMS-2:0], 8'h00};
    for (int unsigned j = 0; j < CORR_SYMS - 1; j++) begin
      if (step_q == StepW'(j)) window_d[0] = syn_q[j+1];
    end
  end

  // Advance one step per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (load_i) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      step_q <= load_step;
    end else if (done_q && take_i) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (step_en) begin
      done_q <= step_q == LastStep;
      step_q <= step_q + StepW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      lambda_q <= load_lambda;
      prev_q   <= load_prev;
      gamma_q  <= load_gamma;
      length_q <= load_length;
      window_q <= load_window;
      syn_q    <= load_syn_i;
      layout_q <= load_layout_i;
      id_q     <= load_id_i;
    end else if (step_en) begin
      lambda_q <= lambda_d;
      prev_q   <= prev_d;
      gamma_q  <= gamma_d;
      length_q <= length_d;
      window_q <= window_d;
    end
  end

  assign idle_o = !busy_q || (done_q && take_i);
  assign done_o = done_q;
  assign out_lambda_o = lambda_q;
  assign out_length_o = length_q;
  assign out_fail_o = length_q > (erased ? CORR_LEN_W'(CORR_MAX_LEN_ERASURE) :
                                           CORR_LEN_W'(CORR_MAX_LEN_NORMAL));
  assign out_syn_o = syn_q;
  assign out_layout_o = layout_q;
  assign out_id_o = id_q;

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({load_i, take_i}));
  a_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> idle_o);
  a_take_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> done_o);
  a_length_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> 32'(length_q) <= CORR_SYMS);
  // A normal line takes 15 steps after its load and an erasure line 8
  a_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_i && load_layout_i.mode == HF_LAYOUT_NORMAL |=> !done_o [* 15] ##1 done_o);
  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o && !take_i |=> done_o && $stable(
      lambda_q
  ) && $stable(
      length_q
  ));
`endif

endmodule
