// Scheduler line-order cover points

module hf_cover_sched #(
    parameter int unsigned Hosts = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             scrub_cmd_i,
    input logic             spare_cmd_i,
    input logic             host_write_i,
    input logic             park_i,
    input logic             host_conflict_i,
    input logic             bg_pending_hit_i,
    input logic             scrub_yield_i,
    input logic [Hosts-1:0] pend_i,
    input logic [Hosts-1:0] pend_rd_i,
    input logic [Hosts-1:0] rd_cap_ok_i,
    input logic [Hosts-1:0] wr_cap_ok_i
);

  logic pend_freed;

  // Pending places that the limits of their host take back
  assign pend_freed = (pend_i & (~wr_cap_ok_i | (pend_rd_i & ~rd_cap_ok_i))) != '0;

  // Scrub and host write on one line, in both orders
  scrub_waits_for_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_cmd_i && park_i);
  host_write_waits_for_background :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_write_i && bg_pending_hit_i);
  host_write_parks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_write_i && host_conflict_i);
  spare_waits_for_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spare_cmd_i && park_i);
  scrub_yields_to_spare :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_yield_i);
  pending_freed_by_limits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pend_freed);

endmodule
