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
    input logic window_full_i,
    input logic load_skip_i,
    input logic stop_i,
    input logic stop_okay_i,
    input logic stop_done_i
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
  slot_published_to_passed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance_i);
  slot_published_skipped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_skip_i);

  // Stop of a pass with lines still in flight
  stop_given_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop_i);
  stop_late_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop_okay_i);
  stop_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop_done_i);

  // Every line slot in use
  window_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && window_full_i);

endmodule
