// Corrector cover points

module hf_cover_corrector
  import hf_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            in_valid_i,
    input logic            in_ready_i,
    input hf_layout_mode_e in_mode_i,
    input logic            out_valid_i,
    input logic            out_ready_i,
    input logic            out_uncorr_i,
    input logic            out_failed_only_i
);

  logic accept;
  assign accept = in_valid_i && in_ready_i;

  // Layouts
  layout_normal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && in_mode_i == HF_LAYOUT_NORMAL);
  layout_degraded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && in_mode_i == HF_LAYOUT_DEGRADED);
  layout_spared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && in_mode_i == HF_LAYOUT_SPARED);

  // Outcomes and stalls
  out_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && out_ready_i && !out_uncorr_i && !out_failed_only_i);
  out_failed_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && out_ready_i && out_failed_only_i);
  out_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && out_ready_i && out_uncorr_i);
  input_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_i);

endmodule
