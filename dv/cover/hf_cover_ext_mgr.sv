// Extent manager cover points

module hf_cover_ext_mgr (
    input logic clk_i,
    input logic rst_ni,
    input logic idle_i,
    input logic check_i,
    input logic apply_i,
    input logic snap_i,
    input logic drain_i,
    input logic check_ok_i,
    input logic release_i,
    input logic add_i,
    input logic share_i,
    input logic drain_free_i,
    input logic drain_timeout_i,
    input logic accept_i,
    input logic refuse_i
);

  // States
  state_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) idle_i);
  state_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_i);
  state_apply :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_i);
  state_snap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snap_i);
  state_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_i);

  // Transitions
  idle_to_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) idle_i && accept_i);
  check_to_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_i && !check_ok_i);
  check_to_apply :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_i && check_ok_i);
  apply_add_to_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_i && add_i);
  apply_share_to_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_i && share_i);
  apply_to_snap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_i && release_i);
  snap_to_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snap_i);
  drain_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_i && !drain_free_i && !drain_timeout_i);
  drain_to_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_free_i);
  drain_timeout_to_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_timeout_i);

  // A command while another runs
  command_refused_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refuse_i && !idle_i);

endmodule
