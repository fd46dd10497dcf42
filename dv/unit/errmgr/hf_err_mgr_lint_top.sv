// Error manager lint wrapper for the two-host build

module hf_err_mgr_lint_top
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = '{
        NumHosts: 2,
        NumSubch: 2,
        IngressDepth: 16,
        RspCreditMax: 32,
        ErrRspDepth: 4,
        TrkEntries: 1024,
        TrkBanks: 8,
        TrkReserved: 32,
        TrkHostMax: 256,
        HostQDepth: 8,
        RdCtx: 128,
        WrCtx: 64,
        RdCtxHostCap: 32,
        WrCtxHostCap: 16,
        RdCtxRsv: 8,
        WrCtxRsv: 8,
        PendingDepth: 4,
        CplDepth: 16,
        TimeoutPrescale: 256,
        TimeoutTicks: 255,
        EventDepth: 64,
        PoisonDepth: 256,
        SpareInFlight: 8,
        ScrubEn: 1'b0,
        SparingEn: 1'b0,
        ExtentMgrEn: 1'b0,
        KeyIds: HF_CFG_DEFAULT.KeyIds,
        EncryptEn: 1'b0
    },
    parameter int unsigned NumEvSrc = 1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_rt_cfg_t rt_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.NumSubch-1:0] rec_valid_i,
    input hf_corr_rec_t [Cfg.NumSubch-1:0] rec_i,
    input logic [Cfg.NumSubch-1:0] wr_err_valid_i,
    input logic [Cfg.NumSubch-1:0][HF_HOST_W-1:0] wr_err_host_i,
    input logic [Cfg.NumHosts-1:0] viol_valid_i,
    input hf_viol_t [Cfg.NumHosts-1:0] viol_i,
    input logic [NumEvSrc-1:0] ev_valid_i,
    input hf_event_t [NumEvSrc-1:0] ev_i,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0] failed_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][HF_DEV_W-1:0] failed_dev_o,
    output logic spare_valid_o,
    output hf_spare_req_t spare_o,
    input logic spare_ready_i,
    input logic evq_pop_i,
    output logic evq_valid_o,
    output hf_event_t evq_head_o,
    output logic evq_overflow_o,
    output logic [6:0] evq_count_o,
    output logic [8:0] poison_count_o,
    output logic poison_full_o,
    input logic stat_rd_i,
    input logic [1:0] stat_sel_i,
    input logic [8:0] stat_idx_i,
    output logic [31:0] stat_data_o,
    output logic msi_valid_o,
    output logic [HF_MSI_DATA_W-1:0] msi_data_o,
    input logic msi_ready_i
);

  hf_err_mgr #(
      .Cfg     (Cfg),
      .NumEvSrc(NumEvSrc)
  ) u_err_mgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rt_cfg_i      (rt_cfg_i),
      .rec_valid_i   (rec_valid_i),
      .rec_i         (rec_i),
      .wr_err_valid_i(wr_err_valid_i),
      .wr_err_host_i (wr_err_host_i),
      .viol_valid_i  (viol_valid_i),
      .viol_i        (viol_i),
      .ev_valid_i    (ev_valid_i),
      .ev_i          (ev_i),
      .failed_o      (failed_o),
      .failed_dev_o  (failed_dev_o),
      .spare_valid_o (spare_valid_o),
      .spare_o       (spare_o),
      .spare_ready_i (spare_ready_i),
      .evq_pop_i     (evq_pop_i),
      .evq_valid_o   (evq_valid_o),
      .evq_head_o    (evq_head_o),
      .evq_overflow_o(evq_overflow_o),
      .evq_count_o   (evq_count_o),
      .poison_count_o(poison_count_o),
      .poison_full_o (poison_full_o),
      .stat_rd_i     (stat_rd_i),
      .stat_sel_i    (stat_sel_i),
      .stat_idx_i    (stat_idx_i),
      .stat_data_o   (stat_data_o),
      .msi_valid_o   (msi_valid_o),
      .msi_data_o    (msi_data_o),
      .msi_ready_i   (msi_ready_i)
  );

endmodule
