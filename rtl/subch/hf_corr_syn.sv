// Corrector input queue and syndromes

module hf_corr_syn
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned IdW   = 4
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic       [HF_CHECK_W-1:0] in_remainder_i,
    input  hf_layout_t                  in_layout_i,
    input  logic       [       IdW-1:0] in_id_i,

    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output syn_t                 out_syn_o,
    output hf_layout_t           out_layout_o,
    output logic       [IdW-1:0] out_id_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic [HF_CHECK_W-1:0] remainder;
    hf_layout_t            layout;
    logic [IdW-1:0]        id;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic full;
  logic empty;
  // Fill level is checked by the queue itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountW-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t [CORR_SYMS-1:0] remainder_bytes;

  // Queue lines until a locator unit is free
  assign push_entry.remainder = in_remainder_i;
  assign push_entry.layout = in_layout_i;
  assign push_entry.id = in_id_i;

  hf_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (in_valid_i && in_ready_o),
      .push_data_i(push_entry),
      .full_o     (full),
      .pop_i      (out_valid_o && out_ready_i),
      .pop_data_o (head),
      .empty_o    (empty),
      .count_o    (count)
  );

  assign in_ready_o = !full;
  assign out_valid_o = !empty;
  assign out_layout_o = head.layout;
  assign out_id_o = head.id;

  // Evaluate the remainder at alpha^0 to alpha^15, byte j weighs x^(15-j)
  assign remainder_bytes = head.remainder;

  for (genvar j = 0; j < CORR_SYMS; j++) begin : g_syn
    always_comb begin
      out_syn_o[j] = '0;
      for (int unsigned i = 0; i < CORR_SYMS; i++) begin
        out_syn_o[j] ^= gf_mul_flat(remainder_bytes[i], gf_alpha(j * (CORR_SYMS - 1 - i)));
      end
    end
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  a_in_layout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> in_layout_i.mode inside {HF_LAYOUT_NORMAL, HF_LAYOUT_DEGRADED,
                                                           HF_LAYOUT_SPARED} &&
                                  (in_layout_i.mode == HF_LAYOUT_NORMAL ||
                                   32'(in_layout_i.dev) < CORR_GROUPS));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      head
  ));
`endif

endmodule
