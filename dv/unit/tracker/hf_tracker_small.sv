// Tracker at two hosts and two subchannels

module hf_tracker_small
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = '{
        NumHosts: 2,
        NumSubch: 2,
        IngressDepth: HF_CFG_DEFAULT.IngressDepth,
        RspCreditMax: HF_CFG_DEFAULT.RspCreditMax,
        ErrRspDepth: HF_CFG_DEFAULT.ErrRspDepth,
        TrkEntries: HF_CFG_DEFAULT.TrkEntries,
        TrkBanks: HF_CFG_DEFAULT.TrkBanks,
        TrkReserved: HF_CFG_DEFAULT.TrkReserved,
        TrkHostMax: HF_CFG_DEFAULT.TrkHostMax,
        HostQDepth: HF_CFG_DEFAULT.HostQDepth,
        RdCtx: HF_CFG_DEFAULT.RdCtx,
        WrCtx: HF_CFG_DEFAULT.WrCtx,
        RdCtxHostCap: HF_CFG_DEFAULT.RdCtxHostCap,
        WrCtxHostCap: HF_CFG_DEFAULT.WrCtxHostCap,
        RdCtxRsv: HF_CFG_DEFAULT.RdCtxRsv,
        WrCtxRsv: HF_CFG_DEFAULT.WrCtxRsv,
        PendingDepth: HF_CFG_DEFAULT.PendingDepth,
        CplDepth: HF_CFG_DEFAULT.CplDepth,
        TimeoutPrescale: HF_CFG_DEFAULT.TimeoutPrescale,
        TimeoutTicks: HF_CFG_DEFAULT.TimeoutTicks,
        EventDepth: 64,
        PoisonDepth: 256,
        SpareInFlight: 8,
        ScrubEn: HF_CFG_DEFAULT.ScrubEn,
        SparingEn: HF_CFG_DEFAULT.SparingEn,
        ExtentMgrEn: HF_CFG_DEFAULT.ExtentMgrEn,
        KeyIds: HF_CFG_DEFAULT.KeyIds,
        EncryptEn: 1'b0
    }
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [Cfg.NumHosts-1:0]                 offer_valid_o,
    output logic [Cfg.NumHosts-1:0][HF_ENTRY_W-1:0] offer_entry_o,
    input  logic [Cfg.NumHosts-1:0]                 take_i,
    input  logic [Cfg.NumHosts-1:0][ HF_DATA_W-1:0] take_data_i,
    input  logic [Cfg.NumHosts-1:0][ HF_MASK_W-1:0] take_mask_i,

    input  logic [Cfg.NumSubch-1:0][          1:0]                 rd_req_i,
    input  logic [Cfg.NumSubch-1:0][          1:0][HF_ENTRY_W-1:0] rd_entry_i,
    output logic [Cfg.NumSubch-1:0][          1:0]                 rd_gnt_o,
    output logic [Cfg.NumSubch-1:0]                                rd_valid_o,
    output logic [Cfg.NumSubch-1:0]                                rd_src_o,
    output logic [Cfg.NumSubch-1:0][HF_DATA_W-1:0]                 rd_data_o,
    output logic [Cfg.NumSubch-1:0][HF_MASK_W-1:0]                 rd_mask_o,

    input logic [Cfg.NumSubch-1:0][1:0]                 done_valid_i,
    input logic [Cfg.NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry_i,
    input logic [Cfg.NumSubch-1:0][1:0][ HF_HOST_W-1:0] done_host_i,

    input logic [Cfg.NumSubch-1:0]                 drop_valid_i,
    input logic [Cfg.NumSubch-1:0][HF_ENTRY_W-1:0] drop_entry_i,
    input logic [Cfg.NumSubch-1:0][ HF_HOST_W-1:0] drop_host_i,

    input  logic                    snap_start_i,
    input  logic [Cfg.NumHosts-1:0] snap_hosts_i,
    output logic                    snap_empty_o
);

  // The testbench checks the snapshot through snap_empty_o only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Cfg.NumHosts-1:0] snap_holders;
  /* verilator lint_on UNUSEDSIGNAL */

  hf_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .offer_valid_o (offer_valid_o),
      .offer_entry_o (offer_entry_o),
      .take_i        (take_i),
      .take_data_i   (take_data_i),
      .take_mask_i   (take_mask_i),
      .rd_req_i      (rd_req_i),
      .rd_entry_i    (rd_entry_i),
      .rd_gnt_o      (rd_gnt_o),
      .rd_valid_o    (rd_valid_o),
      .rd_src_o      (rd_src_o),
      .rd_data_o     (rd_data_o),
      .rd_mask_o     (rd_mask_o),
      .done_valid_i  (done_valid_i),
      .done_entry_i  (done_entry_i),
      .done_host_i   (done_host_i),
      .drop_valid_i  (drop_valid_i),
      .drop_entry_i  (drop_entry_i),
      .drop_host_i   (drop_host_i),
      .snap_start_i  (snap_start_i),
      .snap_hosts_i  (snap_hosts_i),
      .snap_empty_o  (snap_empty_o),
      .snap_holders_o(snap_holders)
  );

endmodule
