// Layout top of the scheduler arbiter

module hf_pnr_sched_arb
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_rt_cfg_t rt_cfg_i,

    // Queue fronts and host state
    input logic     [Cfg.NumHosts-1:0][1:0] front_valid_i,
    input hf_desc_t [Cfg.NumHosts-1:0][1:0] front_i,
    input logic     [Cfg.NumHosts-1:0]      parked_i,
    input logic     [Cfg.NumHosts-1:0]      rd_ok_i,
    input logic     [Cfg.NumHosts-1:0]      wr_ok_i,

    // Output space
    input logic ar_ok_i,
    input logic wq_ok_i,

    // Write-backs
    input  logic wbk_valid_i,
    input  logic wbk_room_i,
    output logic wbk_take_o,

    // Background requests
    input  logic                           bg_valid_i,
    input  hf_bg_req_t                     bg_i,
    output logic                           bg_ready_o,
    input  logic                           bg_parked_i,
    input  logic                           bg_ok_i,
    input  logic                           bg_issue_i,
    output logic                           bg_wait_o,
    output logic       [HF_SUB_LINE_W-1:0] bg_line_o,

    // Decision of the check stage in this cycle
    input logic b_issue_i,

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

  hf_sched_arb #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rt_cfg_i     (rt_cfg_i),
      .front_valid_i(front_valid_i),
      .front_i      (front_i),
      .parked_i     (parked_i),
      .rd_ok_i      (rd_ok_i),
      .wr_ok_i      (wr_ok_i),
      .ar_ok_i      (ar_ok_i),
      .wq_ok_i      (wq_ok_i),
      .wbk_valid_i  (wbk_valid_i),
      .wbk_room_i   (wbk_room_i),
      .wbk_take_o   (wbk_take_o),
      .bg_valid_i   (bg_valid_i),
      .bg_i         (bg_i),
      .bg_ready_o   (bg_ready_o),
      .bg_parked_i  (bg_parked_i),
      .bg_ok_i      (bg_ok_i),
      .bg_issue_i   (bg_issue_i),
      .bg_wait_o    (bg_wait_o),
      .bg_line_o    (bg_line_o),
      .b_issue_i    (b_issue_i),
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
