// Tag table cover points

module hf_cover_host_tags (
    input logic clk_i,
    input logic rst_ni,
    input logic tags_full_i
);

  // Limits
  tag_table_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tags_full_i);

endmodule
