// Merge unit cover points

module hf_cover_rmw
  import hf_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        take_i,
    input hf_kind_e    kind_i,
    input hf_line_st_e state_i
);

  // Partial writes onto unreadable lines
  partial_on_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && kind_i == HF_KIND_RMW && state_i == HF_LINE_UNCORR);
  partial_on_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && kind_i == HF_KIND_RMW && state_i == HF_LINE_POISON);
  partial_on_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && kind_i == HF_KIND_RMW && state_i == HF_LINE_CORRECTED);
  scrub_of_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && kind_i == HF_KIND_SCRUB && state_i == HF_LINE_UNCORR);

endmodule
