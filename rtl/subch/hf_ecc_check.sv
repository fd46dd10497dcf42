// RS(80,64) remainder and fast check

module hf_ecc_check
  import hf_pkg::*;
  import hf_ecc_tables_pkg::*;
#(
    parameter type meta_t = logic
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                        in_valid_i,
    input logic       [ HF_DATA_W-1:0] in_data_i,
    input logic       [HF_CHECK_W-1:0] in_user_i,
    input logic       [           1:0] in_resp_i,
    input hf_layout_t                  in_layout_i,
    input meta_t                       in_meta_i,

    output logic                     out_valid_o,
    output logic    [ HF_DATA_W-1:0] out_data_o,
    output logic    [HF_CHECK_W-1:0] out_check_o,
    output logic    [HF_CHECK_W-1:0] out_remainder_o,
    output hf_chk_e                  out_chk_o,
    output meta_t                    out_meta_o
);

  // Latency is two cycles, with the layout undone and half-line partial checks in the first
  localparam int unsigned Latency = 2;
  localparam int unsigned Slices = 2;
  localparam int unsigned SliceW = HF_DATA_W / Slices;
  localparam int unsigned GroupW = 8 * HF_DEV_BYTES;
  localparam int unsigned DataGroups = HF_DATA_W / GroupW;
  localparam logic [HF_DEV_W-1:0] CheckDev = HF_DEV_W'(DataGroups);

  logic spared;
  logic [DataGroups-1:0][GroupW-1:0] data_groups;
  logic [HF_DATA_W-1:0] data_line;
  logic [HF_CHECK_W-1:0] check_d;

  logic [Slices-1:0][HF_CHECK_W-1:0] partial_d;
  logic [Slices-1:0][HF_CHECK_W-1:0] partial_q;
  logic [HF_DATA_W-1:0] data_q;
  logic [HF_CHECK_W-1:0] check_q;
  logic spared_q;
  logic axi_err_q;
  meta_t meta_q;
  logic valid_q;

  logic [HF_CHECK_W-1:0] remainder_d;
  logic [HF_CHECK_W-1:0] remainder_used;
  logic [HF_CHECK_W-1:0] poison_used;
  hf_chk_e chk_d;

  logic [HF_DATA_W-1:0] out_data_q;
  logic [HF_CHECK_W-1:0] out_check_q;
  logic [HF_CHECK_W-1:0] out_remainder_q;
  hf_chk_e out_chk_q;
  meta_t out_meta_q;
  logic out_valid_q;

  // Move the spared group back from device 9
  assign spared = in_layout_i.mode == HF_LAYOUT_SPARED;

  always_comb begin
    data_groups = in_data_i;
    for (int unsigned d = 0; d < DataGroups; d++) begin
      if (spared && in_layout_i.dev == HF_DEV_W'(d)) data_groups[d] = in_user_i[GroupW+:GroupW];
    end
  end

  assign data_line = data_groups;

  always_comb begin
    check_d = in_user_i;
    if (spared && in_layout_i.dev == CheckDev) check_d[GroupW-1:0] = in_user_i[GroupW+:GroupW];
  end

  // Split the parity network over the data halves
  always_comb begin
    for (int unsigned s = 0; s < Slices; s++) begin
      for (int unsigned k = 0; k < HF_CHECK_W; k++) begin
        partial_d[s][k] = ^(data_line[s*SliceW+:SliceW] & HF_ECC_PARITY_MASK[k][s*SliceW+:SliceW]);
      end
    end
  end

  // Register the stage 1 valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  // Register the stage 1 data
  always_ff @(posedge clk_i) begin
    partial_q <= partial_d;
    data_q    <= data_line;
    check_q   <= check_d;
    spared_q  <= spared;
    axi_err_q <= in_resp_i != HF_AXI_OKAY;
    meta_q    <= in_meta_i;
  end

  // Form the remainder
  always_comb begin
    remainder_d = check_q;
    for (int unsigned s = 0; s < Slices; s++) remainder_d ^= partial_q[s];
  end

  // Classify on group 8 alone when spared, because group 9 is not stored
  always_comb begin
    remainder_used = remainder_d;
    poison_used    = HF_POISON_MARK;
    if (spared_q) begin
      remainder_used[HF_CHECK_W-1:GroupW] = '0;
      poison_used[HF_CHECK_W-1:GroupW]    = '0;
    end
  end

  always_comb begin
    if (axi_err_q) chk_d = HF_CHK_AXI_ERR;
    else if (remainder_used == '0) chk_d = HF_CHK_CLEAN;
    else if (remainder_used == poison_used) chk_d = HF_CHK_POISON;
    else chk_d = HF_CHK_CORRECT;
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= valid_q;
  end

  always_ff @(posedge clk_i) begin
    out_data_q      <= data_q;
    out_check_q     <= check_q;
    out_remainder_q <= remainder_d;
    out_chk_q       <= chk_d;
    out_meta_q      <= meta_q;
  end

  assign out_valid_o     = out_valid_q;
  assign out_data_o      = out_data_q;
  assign out_check_o     = out_check_q;
  assign out_remainder_o = out_remainder_q;
  assign out_chk_o       = out_chk_q;
  assign out_meta_o      = out_meta_q;

`ifndef SYNTHESIS
  // Check the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));

  // Check for known controls and verdict
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_resp_i, in_layout_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_chk_o));

  // Check the layout
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> in_layout_i.mode inside {HF_LAYOUT_NORMAL, HF_LAYOUT_DEGRADED,
                                                           HF_LAYOUT_SPARED});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_layout_i.mode != HF_LAYOUT_NORMAL
                   |-> in_layout_i.dev < HF_DEV_W'(HF_DEVICES));
`endif

endmodule
