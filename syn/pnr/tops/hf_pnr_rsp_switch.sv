// Layout top of the response switch

module hf_pnr_rsp_switch
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests from the return buffers and open hosts
    input logic [Cfg.NumSubch-1:0][Cfg.NumHosts-1:0] req_i,
    input logic [Cfg.NumHosts-1:0]                   host_open_i,

    // Match of this cycle
    output logic [Cfg.NumSubch-1:0]                gnt_valid_o,
    output logic [Cfg.NumSubch-1:0][HF_HOST_W-1:0] gnt_host_o,
    output logic [Cfg.NumHosts-1:0]                match_o,

    // Responses routed to their hosts
    input  logic        [Cfg.NumSubch-1:0] rsp_valid_i,
    input  hf_int_rsp_t [Cfg.NumSubch-1:0] rsp_i,
    output logic        [Cfg.NumHosts-1:0] host_rsp_valid_o,
    output hf_int_rsp_t [Cfg.NumHosts-1:0] host_rsp_o
);

  hf_rsp_switch #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req_i),
      .host_open_i     (host_open_i),
      .gnt_valid_o     (gnt_valid_o),
      .gnt_host_o      (gnt_host_o),
      .match_o         (match_o),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_i           (rsp_i),
      .host_rsp_valid_o(host_rsp_valid_o),
      .host_rsp_o      (host_rsp_o)
  );

endmodule
