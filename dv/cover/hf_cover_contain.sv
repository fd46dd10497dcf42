// Port state cover points

module hf_cover_contain #(
    parameter int unsigned CountW = 11
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              enter_i,
    input logic              leave_i,
    input logic              retired_i,
    input logic              drain_mode_i,
    input logic              fatal_q_i,
    input logic              fatal_d_i,
    input logic              active_q_i,
    input logic              drain_q_i,
    input logic              done_q_i,
    input logic              request_i,
    input logic [CountW-1:0] waiting_i
);

  localparam int unsigned CorrectorReads = 200;

  logic normal_idle;
  logic normal_busy;
  assign normal_idle = !fatal_q_i && !active_q_i && waiting_i == '0;
  assign normal_busy = !fatal_q_i && !active_q_i && waiting_i != '0;

  // States
  state_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fatal_q_i);
  state_reset_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q_i && !drain_q_i && !done_q_i);
  state_reset_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q_i && drain_q_i && !done_q_i);
  state_reset_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q_i && done_q_i);

  // Transitions
  normal_to_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !fatal_q_i && fatal_d_i);
  reset_to_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q_i && !done_q_i && retired_i);
  done_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q_i && done_q_i && request_i);
  reset_to_normal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leave_i);
  request_dropped_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q_i && !request_i && !retired_i);

  // Both modes entered from every port state
  abort_from_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_i && !drain_mode_i && normal_idle);
  abort_from_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_i && !drain_mode_i && normal_busy);
  abort_from_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_i && !drain_mode_i && fatal_q_i);
  drain_from_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_i && drain_mode_i && normal_idle);
  drain_from_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_i && drain_mode_i && normal_busy);
  drain_from_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_i && drain_mode_i && fatal_q_i);

  // Reset with many reads outstanding
  reset_with_200_entries :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      enter_i && 32'(waiting_i) >= CorrectorReads);

endmodule
