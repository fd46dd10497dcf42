// Sparing engine cover points

module hf_cover_sparing (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic load_new_i,
    input logic load_retry_i,
    input logic done_valid_i,
    input logic done_err_i,
    input logic advance_i,
    input logic window_full_i
);

  // Rank states
  state_rank_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_i);

  // Line slot transitions
  slot_free_to_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_new_i);
  slot_issued_to_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i && !done_err_i);
  slot_issued_to_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i && done_err_i);
  slot_retry_to_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_retry_i);
  slot_okay_to_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance_i);

  // Every line slot in use
  window_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && window_full_i);

endmodule
