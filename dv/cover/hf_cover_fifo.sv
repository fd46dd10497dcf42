// Queue fill cover point

module hf_cover_fifo (
    input logic clk_i,
    input logic rst_ni,
    input logic full_i
);

  queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);

endmodule
