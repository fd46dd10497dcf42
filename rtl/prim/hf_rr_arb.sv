// Round-robin arbiter

module hf_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [   N-1:0] req_i,
    input  logic            take_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            valid_o
);

  // Priority mask, set for every index at or after the pointer
  logic [N-1:0] mask_d;
  logic [N-1:0] mask_q;

  logic [N-1:0] masked_req;
  logic masked_valid;
  logic [IdxW-1:0] masked_idx;
  logic [N-1:0] masked_onehot;
  logic [IdxW-1:0] plain_idx;
  logic [N-1:0] plain_onehot;

  assign masked_req = req_i & mask_q;

  // Search above the pointer and from zero in parallel
  hf_ffs #(
      .W(N)
  ) u_ffs_masked (
      .in_i    (masked_req),
      .valid_o (masked_valid),
      .idx_o   (masked_idx),
      .onehot_o(masked_onehot)
  );

  hf_ffs #(
      .W(N)
  ) u_ffs_plain (
      .in_i    (req_i),
      .valid_o (valid_o),
      .idx_o   (plain_idx),
      .onehot_o(plain_onehot)
  );

  assign gnt_o     = masked_valid ? masked_onehot : plain_onehot;
  assign gnt_idx_o = masked_valid ? masked_idx : plain_idx;

  // Move the pointer just past the winner
  always_comb begin
    mask_d = mask_q;
    if (take_i && valid_o) begin
      for (int unsigned i = 0; i < N; i++) begin
        mask_d[i] = (IdxW + 1)'(i) > {1'b0, gnt_idx_o};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o);
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_gnt_in_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> gnt_o[gnt_idx_o]);
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (req_i != '0));
`endif

endmodule
