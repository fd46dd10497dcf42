// Pool map cover points

module hf_cover_pool_map (
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input logic load_done_i
);

  state_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i);
  load_to_ready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && load_done_i);

endmodule
