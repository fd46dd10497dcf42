// Background port arbiter of one subchannel

module hf_bg_arb
  import hf_pkg::*;
(
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Sparing engine
    input  logic       spare_valid_i,
    input  hf_bg_req_t spare_i,
    output logic       spare_ready_o,
    output logic       spare_done_valid_o,

    // Scrubber
    input  logic       scrub_valid_i,
    input  hf_bg_req_t scrub_i,
    output logic       scrub_ready_o,
    output logic       scrub_done_valid_o,

    // Subchannel
    output logic        bg_valid_o,
    output hf_bg_req_t  bg_o,
    input  logic        bg_ready_i,
    input  logic        bg_done_valid_i,
    // Only the kind of a completion is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_bg_done_t bg_done_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic hold_q;
  logic hold_spare_q;
  logic pick_spare;

  // Keep a presented request until it is taken, then prefer sparing
  assign pick_spare = hold_q ? hold_spare_q : spare_valid_i;

  assign bg_valid_o = pick_spare ? spare_valid_i : scrub_valid_i;
  assign bg_o = pick_spare ? spare_i : scrub_i;
  assign spare_ready_o = bg_ready_i && pick_spare;
  assign scrub_ready_o = bg_ready_i && !pick_spare;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      hold_spare_q <= 1'b0;
    end else begin
      hold_q       <= bg_valid_o && !bg_ready_i;
      hold_spare_q <= pick_spare;
    end
  end

  // Return each completion to the engine named by its kind
  assign spare_done_valid_o = bg_done_valid_i && bg_done_i.kind == HF_KIND_SPARE;
  assign scrub_done_valid_o = bg_done_valid_i && bg_done_i.kind == HF_KIND_SCRUB;

`ifndef SYNTHESIS
  a_bg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bg_valid_o && !bg_ready_i |=> bg_valid_o && $stable(
      bg_o
  ));
  a_spare_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_valid_i |-> spare_i.kind == HF_KIND_SPARE && !spare_i.demand);
  a_scrub_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_valid_i |-> scrub_i.kind == HF_KIND_SCRUB);
  a_done_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bg_done_valid_i |-> bg_done_i.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE});
  a_one_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(spare_ready_o && scrub_ready_o));
`endif

endmodule
