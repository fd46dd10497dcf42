// Layout top of the pool map

module hf_pnr_pool_map
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Static partition loaded
    output logic ready_o,

    // Permission copy updates, one word index for every host
    output logic                                          perm_wr_valid_o,
    output logic [HF_PERM_ADDR_W-1:0]                     perm_wr_addr_o,
    output logic [HF_PERM_WORD_W-1:0]                     perm_wr_mask_o,
    output logic [  Cfg.NumHosts-1:0][HF_PERM_WORD_W-1:0] perm_wr_data_o,
    output logic                                          revoke_valid_o,
    output logic [      HF_EXT_W-1:0]                     revoke_ext_o,

    // Extent commands, status and events
    input  logic                             cmd_valid_i,
    input  hf_ext_cmd_t                      cmd_i,
    input  logic           [HF_PERIOD_W-1:0] release_timeout_i,
    output hf_ext_status_t                   status_o,
    output logic                             event_valid_o,
    output hf_event_t                        event_o,

    // Release snapshot
    output logic                    snap_start_o,
    output logic [Cfg.NumHosts-1:0] snap_hosts_o,
    input  logic                    snap_empty_i,
    input  logic [Cfg.NumHosts-1:0] snap_holders_i
);

  hf_pool_map #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_o          (ready_o),
      .perm_wr_valid_o  (perm_wr_valid_o),
      .perm_wr_addr_o   (perm_wr_addr_o),
      .perm_wr_mask_o   (perm_wr_mask_o),
      .perm_wr_data_o   (perm_wr_data_o),
      .revoke_valid_o   (revoke_valid_o),
      .revoke_ext_o     (revoke_ext_o),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .release_timeout_i(release_timeout_i),
      .status_o         (status_o),
      .event_valid_o    (event_valid_o),
      .event_o          (event_o),
      .snap_start_o     (snap_start_o),
      .snap_hosts_o     (snap_hosts_o),
      .snap_empty_i     (snap_empty_i),
      .snap_holders_i   (snap_holders_i)
  );

endmodule
