// Host port containment

module hf_host_contain
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Reset requests and mode
    input logic port_rst_i,
    input logic port_rst_req_i,
    input logic port_rst_drain_i,

    // Port events
    input logic proto_err_i,
    input logic take_i,
    input logic rsp_back_i,
    input logic idle_i,

    // State
    output logic request_o,
    output logic enter_o,
    output logic fatal_o,
    output logic fatal_d_o,
    output logic active_o,
    output logic active_d_o,
    output logic retire_o,
    output logic drain_o,
    output logic done_o
);

  localparam int unsigned WaitCntW = $clog2(Cfg.TrkEntries + 1);

  logic                port_rst_q;
  logic                request;
  logic                enter;
  logic                leave;
  logic                retired;
  logic                fatal_d;
  logic                fatal_q;
  logic                active_d;
  logic                active_q;
  logic                drain_q;
  logic                done_q;
  logic [WaitCntW-1:0] waiting_q;

  // Count the requests whose switch response has not come back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + WaitCntW'(take_i) - WaitCntW'(rsp_back_i);
    end
  end

  // Register the reset input, so it drives no logic in the cycle it arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rst_q <= 1'b0;
    end else begin
      port_rst_q <= port_rst_i;
    end
  end

  // Latch either request, and leave once both are low and done has been shown for a cycle
  assign request = port_rst_q || port_rst_req_i;
  assign enter = request && !active_q;
  assign retired = waiting_q == '0 && idle_i;
  assign leave = active_q && !request && retired && done_q;
  assign active_d = enter || (active_q && !leave);

  // A protocol error in the cycle of a reset request is dropped with the rest
  assign fatal_d = !enter && (fatal_q || proto_err_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q  <= 1'b0;
      active_q <= 1'b0;
      drain_q  <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      fatal_q  <= fatal_d;
      active_q <= active_d;
      if (enter) begin
        drain_q <= port_rst_drain_i;
      end
      if (enter) begin
        done_q <= 1'b0;
      end else if (active_q && retired) begin
        done_q <= 1'b1;
      end
    end
  end

  assign request_o  = request;
  assign enter_o    = enter;
  assign fatal_o    = fatal_q;
  assign fatal_d_o  = fatal_d;
  assign active_o   = active_q;
  assign active_d_o = active_d;
  assign retire_o   = fatal_q || active_q;
  assign drain_o    = active_q && drain_q;
  assign done_o     = done_q;

`ifndef SYNTHESIS
  a_wait_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_back_i && !take_i |-> waiting_q != '0);
  a_wait_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waiting_q) <= Cfg.TrkEntries);
  a_done_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      done_q
  ) |-> $past(
      waiting_q == '0 && idle_i
  ));
  a_leave_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      active_q
  ) |-> $past(
      waiting_q == '0 && idle_i && !request && done_q
  ));
  a_input_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_q && !port_rst_q && !port_rst_req_i |=> !active_q);
  a_no_take_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && done_q |-> !take_i);
  a_fatal_not_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fatal_q && active_q));
  a_fatal_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_q && !request |=> fatal_q);
  a_request_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request |=> active_q);
`endif

endmodule
