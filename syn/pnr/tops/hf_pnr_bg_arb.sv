// Layout top of the background arbiter

module hf_pnr_bg_arb
  import hf_pkg::*;
  import hf_pnr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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
    input  hf_bg_done_t bg_done_i
);

  hf_bg_arb u_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .spare_valid_i     (spare_valid_i),
      .spare_i           (spare_i),
      .spare_ready_o     (spare_ready_o),
      .spare_done_valid_o(spare_done_valid_o),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_i           (scrub_i),
      .scrub_ready_o     (scrub_ready_o),
      .scrub_done_valid_o(scrub_done_valid_o),
      .bg_valid_o        (bg_valid_o),
      .bg_o              (bg_o),
      .bg_ready_i        (bg_ready_i),
      .bg_done_valid_i   (bg_done_valid_i),
      .bg_done_i         (bg_done_i)
  );

endmodule
