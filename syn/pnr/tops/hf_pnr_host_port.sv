// Layout top of the host port

module hf_pnr_host_port
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG,
    localparam type req_t = hf_host_req_t,
    localparam type rsp_t = hf_host_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Host link
    input  logic req_valid_i,
    input  req_t req_i,
    output logic req_credit_o,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_credit_i,
    output logic fatal_o,
    input  logic port_rst_i,
    output logic port_rst_done_o,

    // Containment state
    output logic port_rst_active_o,
    output logic retire_o,
    output logic drain_o,

    // Settings
    input logic                    enable_i,
    input logic [HF_TIMEOUT_W-1:0] timeout_prescale_i,
    input logic [HF_TIMEOUT_W-1:0] timeout_ticks_i,
    input logic                    port_rst_req_i,
    input logic                    port_rst_drain_i,

    // Request pipeline
    output logic     pipe_valid_o,
    output hf_pipe_t pipe_o,
    input  logic     pipe_ready_i,
    input  logic     pipe_idle_i,

    // Tag lookup for the stale check
    input  logic [HF_TAG_W-1:0] chk_tag_i,
    output logic [HF_GEN_W-1:0] chk_gen_o,
    output logic                chk_busy_o,

    // Entry bound at allocation
    input logic                  bind_valid_i,
    input logic [  HF_TAG_W-1:0] bind_tag_i,
    input logic [  HF_GEN_W-1:0] bind_gen_i,
    input logic [HF_ENTRY_W-1:0] bind_entry_i,

    // Error responses from the allocation stage
    input  logic        err_valid_i,
    input  hf_err_rsp_t err_i,
    output logic        err_ready_o,

    // Response switch
    output logic        sw_open_o,
    input  logic        sw_match_i,
    input  logic        sw_rsp_valid_i,
    input  hf_int_rsp_t sw_rsp_i,

    // Switch response back at the port, delivered or dropped
    output logic rsp_back_o
);

  hf_host_port #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_credit_o      (req_credit_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_o             (rsp_o),
      .rsp_credit_i      (rsp_credit_i),
      .fatal_o           (fatal_o),
      .port_rst_i        (port_rst_i),
      .port_rst_done_o   (port_rst_done_o),
      .port_rst_active_o (port_rst_active_o),
      .retire_o          (retire_o),
      .drain_o           (drain_o),
      .enable_i          (enable_i),
      .timeout_prescale_i(timeout_prescale_i),
      .timeout_ticks_i   (timeout_ticks_i),
      .port_rst_req_i    (port_rst_req_i),
      .port_rst_drain_i  (port_rst_drain_i),
      .pipe_valid_o      (pipe_valid_o),
      .pipe_o            (pipe_o),
      .pipe_ready_i      (pipe_ready_i),
      .pipe_idle_i       (pipe_idle_i),
      .chk_tag_i         (chk_tag_i),
      .chk_gen_o         (chk_gen_o),
      .chk_busy_o        (chk_busy_o),
      .bind_valid_i      (bind_valid_i),
      .bind_tag_i        (bind_tag_i),
      .bind_gen_i        (bind_gen_i),
      .bind_entry_i      (bind_entry_i),
      .err_valid_i       (err_valid_i),
      .err_i             (err_i),
      .err_ready_o       (err_ready_o),
      .sw_open_o         (sw_open_o),
      .sw_match_i        (sw_match_i),
      .sw_rsp_valid_i    (sw_rsp_valid_i),
      .sw_rsp_i          (sw_rsp_i),
      .rsp_back_o        (rsp_back_o)
  );

endmodule
