// Layout top of the host queues and their arbiter

module hf_pnr_sched_select
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_rt_cfg_t rt_cfg_i,

    // Host queues
    input  logic     [Cfg.NumHosts-1:0] q_push_i,
    input  hf_desc_t [Cfg.NumHosts-1:0] q_desc_i,
    output logic     [Cfg.NumHosts-1:0] q_ready_o,

    // Retiring hosts and their removed heads
    input  logic     [Cfg.NumHosts-1:0] host_retire_i,
    input  logic     [Cfg.NumHosts-1:0] host_drain_i,
    output logic                        disc_valid_o,
    output hf_desc_t                    disc_o,
    input  logic     [Cfg.NumHosts-1:0] disc_ready_i,

    // Host state from the check stage
    input  logic [Cfg.NumHosts-1:0] pop_i,
    input  logic [Cfg.NumHosts-1:0] hold_i,
    output logic [Cfg.NumHosts-1:0] drop_o,
    input  logic [Cfg.NumHosts-1:0] parked_i,
    input  logic [Cfg.NumHosts-1:0] rd_ok_i,
    input  logic [Cfg.NumHosts-1:0] wr_ok_i,

    // Output space
    input logic ar_ok_i,
    input logic wq_ok_i,

    // Write-backs
    input  logic wbk_valid_i,
    input  logic wbk_room_i,
    output logic wbk_take_o,

    // Background requests
    input  logic       bg_valid_i,
    input  hf_bg_req_t bg_i,
    output logic       bg_ready_o,
    input  logic       bg_parked_i,
    input  logic       bg_ok_i,
    input  logic       bg_issue_i,
    input  logic       bg_drop_i,

    // Decision of the check stage in this cycle
    input logic issue_i,

    // Check stage registers
    output logic                     b_valid_o,
    output logic                     b_wbk_o,
    output logic                     b_bg_o,
    output hf_kind_e                 b_kind_o,
    output logic                     b_demand_o,
    output logic                     b_squash_o,
    output logic     [HF_HOST_W-1:0] b_host_o,
    output hf_desc_t                 b_desc_o
);

  // Queue fronts
  logic [Cfg.NumHosts-1:0][1:0] front_valid;
  hf_desc_t [Cfg.NumHosts-1:0][1:0] front;

  logic bg_valid;

  hf_sched_queues #(
      .Cfg(Cfg)
  ) u_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (q_push_i),
      .desc_i       (q_desc_i),
      .ready_o      (q_ready_o),
      .pop_i        (pop_i),
      .front_valid_o(front_valid),
      .front_o      (front),
      .retire_i     (host_retire_i),
      .drain_i      (host_drain_i),
      .hold_i       (hold_i),
      .drop_o       (drop_o),
      .disc_valid_o (disc_valid_o),
      .disc_o       (disc_o),
      .disc_ready_i (disc_ready_i)
  );

  // Background requests exist only with the scrubber or the sparing engine
  assign bg_valid = bg_valid_i && (Cfg.ScrubEn || Cfg.SparingEn);

  // The waiting background request and its line are read only by the
  // scheduler's assertions, so they stay unconnected.
  hf_sched_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rt_cfg_i     (rt_cfg_i),
      .front_valid_i(front_valid),
      .front_i      (front),
      .parked_i     (parked_i),
      .rd_ok_i      (rd_ok_i),
      .wr_ok_i      (wr_ok_i),
      .ar_ok_i      (ar_ok_i),
      .wq_ok_i      (wq_ok_i),
      .wbk_valid_i  (wbk_valid_i),
      .wbk_room_i   (wbk_room_i),
      .wbk_take_o   (wbk_take_o),
      .bg_valid_i   (bg_valid),
      .bg_i         (bg_i),
      .bg_ready_o   (bg_ready_o),
      .bg_parked_i  (bg_parked_i),
      .bg_ok_i      (bg_ok_i),
      .bg_issue_i   (bg_issue_i || bg_drop_i),
      .bg_wait_o    (),
      .bg_line_o    (),
      .b_issue_i    (issue_i),
      .b_valid_o    (b_valid_o),
      .b_wbk_o      (b_wbk_o),
      .b_bg_o       (b_bg_o),
      .b_kind_o     (b_kind_o),
      .b_demand_o   (b_demand_o),
      .b_squash_o   (b_squash_o),
      .b_host_o     (b_host_o),
      .b_desc_o     (b_desc_o)
  );

endmodule
