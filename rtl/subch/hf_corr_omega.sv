// Error evaluator

module hf_corr_omega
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

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  loc_t                        in_lambda_i,
    input  logic       [CORR_LEN_W-1:0] in_length_i,
    input  logic                        in_fail_i,
    input  syn_t                        in_syn_i,
    input  hf_layout_t                  in_layout_i,
    input  logic       [       IdW-1:0] in_id_i,

    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output loc_t                        out_lambda_o,
    output eval_t                       out_omega_o,
    output logic       [CORR_LEN_W-1:0] out_length_o,
    output logic                        out_fail_o,
    output hf_layout_t                  out_layout_o,
    output logic       [       IdW-1:0] out_id_o
);

  // Omega(k) = sum of lambda(i) * S(k-i) for k = 0 to 11, 78 products. Each pass forms two
  // pairs of coefficients k and 11-k, 13 products a pair, so three passes cover them all.
  localparam int unsigned Pairs = 2;
  localparam int unsigned Passes = CORR_EVAL_TERMS / (2 * Pairs);
  localparam int unsigned PassW = 2;
  localparam int unsigned PairTerms = CORR_EVAL_TERMS + 1;
  localparam logic [PassW-1:0] DonePass = PassW'(Passes);

  logic valid_q;
  logic [PassW-1:0] pass_q;
  loc_t lambda_q;
  eval_t syn_q;
  eval_t omega_q;
  logic [CORR_LEN_W-1:0] length_q;
  logic fail_q;
  hf_layout_t layout_q;
  logic [IdW-1:0] id_q;

  logic accept;
  logic computing;
  gf_t [Pairs-1:0][PairTerms-1:0] operand_lambda;
  gf_t [Pairs-1:0][PairTerms-1:0] operand_syn;
  gf_t [Pairs-1:0][PairTerms-1:0] product;
  gf_t [Pairs-1:0] sum_low;
  gf_t [Pairs-1:0] sum_high;
  eval_t omega_d;

  assign out_valid_o = valid_q && pass_q == DonePass;
  assign accept = in_valid_i && in_ready_o;
  assign in_ready_o = !valid_q || (out_valid_o && out_ready_i);
  assign computing = valid_q && pass_q != DonePass;

  // Select the operands of this pass
  always_comb begin
    operand_lambda = '0;
    operand_syn    = '0;
    for (int unsigned pass = 0; pass < Passes; pass++) begin
      if (pass_q == PassW'(pass)) begin
        for (int unsigned b = 0; b < Pairs; b++) begin
          for (int unsigned m = 0; m < PairTerms; m++) begin
            if (m <= 2 * pass + b) begin
              operand_lambda[b][m] = lambda_q[m];
              operand_syn[b][m]    = syn_q[2*pass+b-m];
            end else begin
              operand_lambda[b][m] = lambda_q[m-(2*pass+b)-1];
              operand_syn[b][m]    = syn_q[PairTerms-1-m];
            end
          end
        end
      end
    end
  end

  // Multiply and sum each pair
  always_comb begin
    for (int unsigned b = 0; b < Pairs; b++) begin
      for (int unsigned m = 0; m < PairTerms; m++) begin
        product[b][m] = gf_mul_flat(operand_lambda[b][m], operand_syn[b][m]);
      end
    end
  end

  always_comb begin
    sum_low  = '0;
    sum_high = '0;
    omega_d  = omega_q;
    for (int unsigned pass = 0; pass < Passes; pass++) begin
      if (pass_q == PassW'(pass)) begin
        for (int unsigned b = 0; b < Pairs; b++) begin
          for (int unsigned m = 0; m < PairTerms; m++) begin
            if (m <= 2 * pass + b) sum_low[b] ^= product[b][m];
            else sum_high[b] ^= product[b][m];
          end
          omega_d[2*pass+b] = sum_low[b];
          omega_d[CORR_EVAL_TERMS-1-(2*pass+b)] = sum_high[b];
        end
      end
    end
  end

  // Hold one line, three passes then wait to be taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      pass_q  <= '0;
    end else if (accept) begin
      valid_q <= 1'b1;
      pass_q  <= '0;
    end else if (out_valid_o && out_ready_i) begin
      valid_q <= 1'b0;
    end else if (computing) begin
      pass_q <= pass_q + PassW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      lambda_q <= in_lambda_i;
      syn_q    <= in_syn_i[CORR_EVAL_TERMS-1:0];
      length_q <= in_length_i;
      fail_q   <= in_fail_i;
      layout_q <= in_layout_i;
      id_q     <= in_id_i;
    end
    if (computing) omega_q <= omega_d;
  end

  assign out_lambda_o = lambda_q;
  assign out_omega_o = omega_q;
  assign out_length_o = length_q;
  assign out_fail_o = fail_q;
  assign out_layout_o = layout_q;
  assign out_id_o = id_q;

  // Upper syndromes only steer the locator
  logic unused_syn;
  assign unused_syn = ^in_syn_i[CORR_SYMS-1:CORR_EVAL_TERMS];

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> !out_valid_o [* 3] ##1 out_valid_o);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      omega_q
  ) && $stable(
      id_q
  ));
`endif

endmodule
