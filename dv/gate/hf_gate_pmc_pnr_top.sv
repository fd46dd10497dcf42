// Netlist of the layout top behind its RTL ports

module hf_gate_pmc_pnr_top
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG,
    localparam int unsigned NumHosts = Cfg.NumHosts,
    localparam int unsigned NumSubch = Cfg.NumSubch
) (
    input logic clk_i,
    input logic rst_ni,

    // Host ports
    input  logic         [NumHosts-1:0] host_req_valid_i,
    input  hf_host_req_t [NumHosts-1:0] host_req_i,
    output logic         [NumHosts-1:0] host_req_credit_o,
    output logic         [NumHosts-1:0] host_rsp_valid_o,
    output hf_host_rsp_t [NumHosts-1:0] host_rsp_o,
    input  logic         [NumHosts-1:0] host_rsp_credit_i,
    output logic         [NumHosts-1:0] host_fatal_o,
    input  logic         [NumHosts-1:0] host_port_rst_i,
    output logic         [NumHosts-1:0] host_port_rst_done_o,

    // Subchannel ports
    output logic       [NumSubch-1:0] axi_aw_valid_o,
    output hf_axi_ax_t [NumSubch-1:0] axi_aw_o,
    input  logic       [NumSubch-1:0] axi_aw_ready_i,
    output logic       [NumSubch-1:0] axi_w_valid_o,
    output hf_axi_w_t  [NumSubch-1:0] axi_w_o,
    input  logic       [NumSubch-1:0] axi_w_ready_i,
    input  logic       [NumSubch-1:0] axi_b_valid_i,
    input  hf_axi_b_t  [NumSubch-1:0] axi_b_i,
    output logic       [NumSubch-1:0] axi_b_ready_o,
    output logic       [NumSubch-1:0] axi_ar_valid_o,
    output hf_axi_ax_t [NumSubch-1:0] axi_ar_o,
    input  logic       [NumSubch-1:0] axi_ar_ready_i,
    input  logic       [NumSubch-1:0] axi_r_valid_i,
    input  hf_axi_r_t  [NumSubch-1:0] axi_r_i,
    output logic       [NumSubch-1:0] axi_r_ready_o,

    // Register port
    input  logic                     apb_psel_i,
    input  logic                     apb_penable_i,
    input  logic                     apb_pwrite_i,
    input  logic [HF_APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [HF_APB_DATA_W-1:0] apb_pwdata_i,
    output logic [HF_APB_DATA_W-1:0] apb_prdata_o,
    output logic                     apb_pready_o,
    output logic                     apb_pslverr_o,

    // Message-signaled interrupt
    output logic                     msi_valid_o,
    output logic [HF_MSI_DATA_W-1:0] msi_data_o,
    input  logic                     msi_ready_i
);

  // Flat vectors of the struct ports, in the packed bit order
  logic [$bits(host_req_i)-1:0] host_req_flat_i;
  logic [$bits(host_rsp_o)-1:0] host_rsp_flat_o;
  logic [$bits(axi_aw_o)-1:0] axi_aw_flat_o;
  logic [$bits(axi_w_o)-1:0] axi_w_flat_o;
  logic [$bits(axi_b_i)-1:0] axi_b_flat_i;
  logic [$bits(axi_ar_o)-1:0] axi_ar_flat_o;
  logic [$bits(axi_r_i)-1:0] axi_r_flat_i;

  assign host_req_flat_i = host_req_i;
  assign host_rsp_o = host_rsp_flat_o;
  assign axi_aw_o = axi_aw_flat_o;
  assign axi_w_o = axi_w_flat_o;
  assign axi_b_flat_i = axi_b_i;
  assign axi_ar_o = axi_ar_flat_o;
  assign axi_r_flat_i = axi_r_i;

  hf_pmc_pnr_top u_netlist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .host_req_valid_i    (host_req_valid_i),
      .host_req_i          (host_req_flat_i),
      .host_req_credit_o   (host_req_credit_o),
      .host_rsp_valid_o    (host_rsp_valid_o),
      .host_rsp_o          (host_rsp_flat_o),
      .host_rsp_credit_i   (host_rsp_credit_i),
      .host_fatal_o        (host_fatal_o),
      .host_port_rst_i     (host_port_rst_i),
      .host_port_rst_done_o(host_port_rst_done_o),
      .axi_aw_valid_o      (axi_aw_valid_o),
      .axi_aw_o            (axi_aw_flat_o),
      .axi_aw_ready_i      (axi_aw_ready_i),
      .axi_w_valid_o       (axi_w_valid_o),
      .axi_w_o             (axi_w_flat_o),
      .axi_w_ready_i       (axi_w_ready_i),
      .axi_b_valid_i       (axi_b_valid_i),
      .axi_b_i             (axi_b_flat_i),
      .axi_b_ready_o       (axi_b_ready_o),
      .axi_ar_valid_o      (axi_ar_valid_o),
      .axi_ar_o            (axi_ar_flat_o),
      .axi_ar_ready_i      (axi_ar_ready_i),
      .axi_r_valid_i       (axi_r_valid_i),
      .axi_r_i             (axi_r_flat_i),
      .axi_r_ready_o       (axi_r_ready_o),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .msi_valid_o         (msi_valid_o),
      .msi_data_o          (msi_data_o),
      .msi_ready_i         (msi_ready_i)
  );

  // Stop at elaboration if a netlist port differs from its RTL width
  `define HF_GATE_CHECK_WIDTH(port) \
  if ($bits(port) != `HF_GATE_W_``port) begin : g_width_``port \
    $fatal(1, "netlist port %s has %0d bits, RTL %0d", `"port`", `HF_GATE_W_``port, $bits(port)); \
  end

  `HF_GATE_CHECK_WIDTH(clk_i)
  `HF_GATE_CHECK_WIDTH(rst_ni)
  `HF_GATE_CHECK_WIDTH(host_req_valid_i)
  `HF_GATE_CHECK_WIDTH(host_req_i)
  `HF_GATE_CHECK_WIDTH(host_req_credit_o)
  `HF_GATE_CHECK_WIDTH(host_rsp_valid_o)
  `HF_GATE_CHECK_WIDTH(host_rsp_o)
  `HF_GATE_CHECK_WIDTH(host_rsp_credit_i)
  `HF_GATE_CHECK_WIDTH(host_fatal_o)
  `HF_GATE_CHECK_WIDTH(host_port_rst_i)
  `HF_GATE_CHECK_WIDTH(host_port_rst_done_o)
  `HF_GATE_CHECK_WIDTH(axi_aw_valid_o)
  `HF_GATE_CHECK_WIDTH(axi_aw_o)
  `HF_GATE_CHECK_WIDTH(axi_aw_ready_i)
  `HF_GATE_CHECK_WIDTH(axi_w_valid_o)
  `HF_GATE_CHECK_WIDTH(axi_w_o)
  `HF_GATE_CHECK_WIDTH(axi_w_ready_i)
  `HF_GATE_CHECK_WIDTH(axi_b_valid_i)
  `HF_GATE_CHECK_WIDTH(axi_b_i)
  `HF_GATE_CHECK_WIDTH(axi_b_ready_o)
  `HF_GATE_CHECK_WIDTH(axi_ar_valid_o)
  `HF_GATE_CHECK_WIDTH(axi_ar_o)
  `HF_GATE_CHECK_WIDTH(axi_ar_ready_i)
  `HF_GATE_CHECK_WIDTH(axi_r_valid_i)
  `HF_GATE_CHECK_WIDTH(axi_r_i)
  `HF_GATE_CHECK_WIDTH(axi_r_ready_o)
  `HF_GATE_CHECK_WIDTH(apb_psel_i)
  `HF_GATE_CHECK_WIDTH(apb_penable_i)
  `HF_GATE_CHECK_WIDTH(apb_pwrite_i)
  `HF_GATE_CHECK_WIDTH(apb_paddr_i)
  `HF_GATE_CHECK_WIDTH(apb_pwdata_i)
  `HF_GATE_CHECK_WIDTH(apb_prdata_o)
  `HF_GATE_CHECK_WIDTH(apb_pready_o)
  `HF_GATE_CHECK_WIDTH(apb_pslverr_o)
  `HF_GATE_CHECK_WIDTH(msi_valid_o)
  `HF_GATE_CHECK_WIDTH(msi_data_o)
  `HF_GATE_CHECK_WIDTH(msi_ready_i)
  `undef HF_GATE_CHECK_WIDTH

endmodule
