// Event queue cover points

module hf_cover_evq (
    input logic clk_i,
    input logic rst_ni,
    input logic overflow_i,
    input logic store_full_i,
    input logic msi_valid_i,
    input logic msi_ready_i
);

  queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_full_i);
  overflow_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overflow_i);
  msi_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) msi_valid_i && !msi_ready_i);

endmodule
