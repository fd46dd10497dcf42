// Address decoder

module hf_addr_decode
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hf_window_t [HF_WINDOWS-1:0] window_i,

    input  logic     in_valid_i,
    input  hf_pipe_t in_i,
    output logic     in_ready_o,

    output logic     out_valid_o,
    output hf_pipe_t out_o,
    input  logic     out_ready_i
);

  localparam int unsigned GranSmallW = 2;
  localparam int unsigned GranLargeW = 6;

  logic [HF_WIN_UNIT_W-1:0] unit;
  logic [HF_EXT_LINE_W-1:0] unit_offset;

  logic [HF_WINDOWS-1:0] hit;
  logic [HF_WINDOWS-1:0][HF_SUBCH_W-1:0] win_subch;
  logic [HF_WINDOWS-1:0][HF_SUB_LINE_W-1:0] win_line;

  logic [HF_WIN_W-1:0] first_hit;
  logic any_hit;
  // Only the index of the winner is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HF_WINDOWS-1:0] first_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  hf_pipe_t out_d;
  hf_pipe_t out_q;
  logic out_valid_q;
  logic load;

  assign unit = in_i.addr[HF_HOST_LINE_W-1:HF_EXT_LINE_W];
  assign unit_offset = in_i.addr[HF_EXT_LINE_W-1:0];

  // Compare and map every window in parallel
  for (genvar w = 0; w < HF_WINDOWS; w++) begin : gen_window
    hf_window_t window;
    logic [HF_WIN_UNIT_W-1:0] rel_unit;
    logic [HF_SUB_LINE_W+HF_SUBCH_W-1:0] offset;
    logic [HF_SUBCH_W-1:0] way;
    logic [HF_SUB_LINE_W-1:0] local_line;

    assign window   = window_i[w];
    assign rel_unit = unit - window.base;
    assign hit[w]   = window.valid && unit >= window.base && rel_unit < window.size;

    // Only the low bits of the offset reach the local line
    assign offset   = {rel_unit[HF_SUB_LINE_W+HF_SUBCH_W-HF_EXT_LINE_W-1:0], unit_offset};

    // Take the way bits above the granule and close the gap they leave
    always_comb begin
      way        = '0;
      local_line = offset[HF_SUB_LINE_W-1:0];
      unique case ({
        window.gran_4k, window.ways_log2
      })
        3'b0_01: begin
          way        = HF_SUBCH_W'(offset[GranSmallW+:1]);
          local_line = {offset[HF_SUB_LINE_W:GranSmallW+1], offset[GranSmallW-1:0]};
        end
        3'b0_10: begin
          way        = HF_SUBCH_W'(offset[GranSmallW+:2]);
          local_line = {offset[HF_SUB_LINE_W+1:GranSmallW+2], offset[GranSmallW-1:0]};
        end
        3'b0_11: begin
          way        = HF_SUBCH_W'(offset[GranSmallW+:3]);
          local_line = {offset[HF_SUB_LINE_W+2:GranSmallW+3], offset[GranSmallW-1:0]};
        end
        3'b1_01: begin
          way        = HF_SUBCH_W'(offset[GranLargeW+:1]);
          local_line = {offset[HF_SUB_LINE_W:GranLargeW+1], offset[GranLargeW-1:0]};
        end
        3'b1_10: begin
          way        = HF_SUBCH_W'(offset[GranLargeW+:2]);
          local_line = {offset[HF_SUB_LINE_W+1:GranLargeW+2], offset[GranLargeW-1:0]};
        end
        3'b1_11: begin
          way        = HF_SUBCH_W'(offset[GranLargeW+:3]);
          local_line = {offset[HF_SUB_LINE_W+2:GranLargeW+3], offset[GranLargeW-1:0]};
        end
        default: ;
      endcase
    end

    assign win_subch[w] = window.first_subch | way;
    assign win_line[w] = {
      local_line[HF_SUB_LINE_W-1:HF_EXT_LINE_W] + window.local_base, local_line[HF_EXT_LINE_W-1:0]
    };
  end

  // Let the lowest-numbered hit win
  hf_ffs #(
      .W(HF_WINDOWS)
  ) u_first_hit (
      .in_i    (hit),
      .valid_o (any_hit),
      .idx_o   (first_hit),
      .onehot_o(first_onehot)
  );

  // A subchannel the build does not have is a miss
  always_comb begin
    out_d         = in_i;
    out_d.subch   = win_subch[first_hit];
    out_d.line    = win_line[first_hit];
    out_d.perm    = HF_PERM_NONE;
    out_d.dec_err = !any_hit || 32'(win_subch[first_hit]) >= Cfg.NumSubch;
    if (out_d.dec_err) begin
      out_d.subch = '0;
      out_d.line  = '0;
    end
  end

  // Register the result
  assign in_ready_o = !out_valid_q || out_ready_i;
  assign load = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      out_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
  a_subch_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_o.dec_err |-> 32'(out_o.subch) < Cfg.NumSubch);
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
`endif

endmodule
