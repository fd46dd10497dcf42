// Layout top of the host port containment

module hf_pnr_host_contain
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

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

  hf_host_contain #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_rst_i      (port_rst_i),
      .port_rst_req_i  (port_rst_req_i),
      .port_rst_drain_i(port_rst_drain_i),
      .proto_err_i     (proto_err_i),
      .take_i          (take_i),
      .rsp_back_i      (rsp_back_i),
      .idle_i          (idle_i),
      .request_o       (request_o),
      .enter_o         (enter_o),
      .fatal_o         (fatal_o),
      .fatal_d_o       (fatal_d_o),
      .active_o        (active_o),
      .active_d_o      (active_d_o),
      .retire_o        (retire_o),
      .drain_o         (drain_o),
      .done_o          (done_o)
  );

endmodule
