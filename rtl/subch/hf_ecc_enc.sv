// RS(80,64) line encoder

module hf_ecc_enc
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

    input logic                                  in_valid_i,
    input logic       [           HF_DATA_W-1:0] in_data_i,
    input logic                                  in_poison_i,
    input hf_layout_t                            in_layout_i,
    input logic       [HF_DATA_W+HF_CHECK_W-1:0] in_inject_i,
    input meta_t                                 in_meta_i,

    output logic                   out_valid_o,
    output logic  [ HF_DATA_W-1:0] out_data_o,
    output logic  [HF_CHECK_W-1:0] out_user_o,
    output meta_t                  out_meta_o
);

  // Latency is two cycles, with half-line partial checks in the first and the rest in the second
  localparam int unsigned Latency = 2;
  localparam int unsigned Slices = 2;
  localparam int unsigned SliceW = HF_DATA_W / Slices;
  localparam int unsigned GroupW = 8 * HF_DEV_BYTES;
  localparam int unsigned DataGroups = HF_DATA_W / GroupW;
  localparam int unsigned DataGroupIdxW = $clog2(DataGroups);
  localparam logic [HF_DEV_W-1:0] CheckDev = HF_DEV_W'(DataGroups);

  typedef enum logic [1:0] {
    SpareNone,
    SpareData,
    SpareCheck
  } spare_src_e;

  logic [DataGroups-1:0][GroupW-1:0] data_groups;

  logic [Slices-1:0][HF_CHECK_W-1:0] partial_d;
  logic [Slices-1:0][HF_CHECK_W-1:0] partial_q;
  logic [HF_DATA_W-1:0] data_q;
  logic [GroupW-1:0] spare_data_d;
  logic [GroupW-1:0] spare_data_q;
  spare_src_e spare_src_d;
  spare_src_e spare_src_q;
  logic poison_q;
  logic [HF_CHECK_W-1:0] inject_user_q;
  meta_t meta_q;
  logic valid_q;

  logic [HF_CHECK_W-1:0] check;
  logic [HF_CHECK_W-1:0] user_d;

  logic [HF_DATA_W-1:0] out_data_q;
  logic [HF_CHECK_W-1:0] out_user_q;
  meta_t out_meta_q;
  logic out_valid_q;

  // Split the parity network over the data halves
  always_comb begin
    for (int unsigned s = 0; s < Slices; s++) begin
      for (int unsigned k = 0; k < HF_CHECK_W; k++) begin
        partial_d[s][k] = ^(in_data_i[s*SliceW+:SliceW] & HF_ECC_PARITY_MASK[k][s*SliceW+:SliceW]);
      end
    end
  end

  // Pick what goes to device 9 in the spared layout
  assign data_groups  = in_data_i;
  assign spare_data_d = data_groups[in_layout_i.dev[DataGroupIdxW-1:0]];

  always_comb begin
    spare_src_d = SpareNone;
    if (in_layout_i.mode == HF_LAYOUT_SPARED) begin
      if (in_layout_i.dev < CheckDev) spare_src_d = SpareData;
      else if (in_layout_i.dev == CheckDev) spare_src_d = SpareCheck;
    end
  end

  // Register the stage 1 valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  // Register the stage 1 data
  // Data errors are injected here because the network has already taken the clean data.
  always_ff @(posedge clk_i) begin
    partial_q     <= partial_d;
    data_q        <= in_data_i ^ in_inject_i[HF_DATA_W-1:0];
    spare_data_q  <= spare_data_d;
    spare_src_q   <= spare_src_d;
    poison_q      <= in_poison_i;
    inject_user_q <= in_inject_i[HF_DATA_W+:HF_CHECK_W];
    meta_q        <= in_meta_i;
  end

  // Combine halves and apply the poison mark
  always_comb begin
    check = '0;
    for (int unsigned s = 0; s < Slices; s++) check ^= partial_q[s];
    if (poison_q) check ^= HF_POISON_MARK;
  end

  // Place the spared group and inject errors
  always_comb begin
    user_d = check;
    unique case (spare_src_q)
      SpareData:  user_d[GroupW+:GroupW] = spare_data_q;
      SpareCheck: user_d[GroupW+:GroupW] = check[GroupW-1:0];
      default:    ;
    endcase
    user_d ^= inject_user_q;
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= valid_q;
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= data_q;
    out_user_q <= user_d;
    out_meta_q <= meta_q;
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_user_o  = out_user_q;
  assign out_meta_o  = out_meta_q;

`ifndef SYNTHESIS
  // Check the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));

  // Check for known controls
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_poison_i, in_layout_i}
  ));

  // Check the layout
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> in_layout_i.mode inside {HF_LAYOUT_NORMAL, HF_LAYOUT_DEGRADED,
                                                           HF_LAYOUT_SPARED});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_layout_i.mode != HF_LAYOUT_NORMAL
                   |-> in_layout_i.dev < HF_DEV_W'(HF_DEVICES));
`endif

endmodule
