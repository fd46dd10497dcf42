// Return path at two hosts and two subchannels, for lint

module retpath_lint_top
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Subchannel ports
    input  logic        [1:0]                                    r_valid_i,
    input  hf_axi_r_t   [1:0]                                    r_i,
    output logic        [1:0]                                    r_ready_o,
    input  logic        [1:0]                                    b_valid_i,
    input  hf_axi_b_t   [1:0]                                    b_i,
    output logic        [1:0]                                    b_ready_o,
    input  logic        [1:0]                                    rd_issue_valid_i,
    input  logic        [1:0][    HF_RCTX_W-1:0]                 rd_issue_ctx_i,
    input  hf_rd_meta_t [1:0]                                    rd_issue_meta_i,
    input  logic        [1:0]                                    wr_issue_valid_i,
    input  logic        [1:0][    HF_WCTX_W-1:0]                 wr_issue_ctx_i,
    input  hf_wr_meta_t [1:0]                                    wr_issue_meta_i,
    input  logic        [1:0][HF_SUB_LINE_W-1:0]                 wr_issue_line_i,
    output logic        [1:0]                                    rctx_unmatch_valid_o,
    output logic        [1:0][    HF_RCTX_W-1:0]                 rctx_unmatch_id_o,
    output logic        [1:0]                                    rctx_free_valid_o,
    output logic        [1:0][    HF_RCTX_W-1:0]                 rctx_free_id_o,
    output logic        [1:0]                                    wctx_unmatch_valid_o,
    output logic        [1:0][    HF_WCTX_W-1:0]                 wctx_unmatch_id_o,
    output logic        [1:0]                                    wctx_bg_unmatch_valid_o,
    output logic        [1:0][    HF_WCTX_W-1:0]                 wctx_bg_unmatch_id_o,
    output logic        [1:0]                                    wctx_held_valid_o,
    output logic        [1:0][    HF_WCTX_W-1:0]                 wctx_held_id_o,
    output logic        [1:0]                                    wctx_free_valid_o,
    output logic        [1:0][    HF_WCTX_W-1:0]                 wctx_free_id_o,
    output logic        [1:0][              1:0]                 done_valid_o,
    output logic        [1:0][              1:0][HF_ENTRY_W-1:0] done_entry_o,
    output logic        [1:0][              1:0][ HF_HOST_W-1:0] done_host_o,
    output logic        [1:0]                                    cpl_sent_valid_o,
    output logic        [1:0][    HF_HOST_W-1:0]                 cpl_sent_host_o,
    output logic        [1:0]                                    drop_valid_o,
    output logic        [1:0][   HF_ENTRY_W-1:0]                 drop_entry_o,
    output logic        [1:0][    HF_HOST_W-1:0]                 drop_host_o,
    output logic        [1:0]                                    wb_rd_req_o,
    output logic        [1:0][   HF_ENTRY_W-1:0]                 wb_rd_entry_o,
    input  logic        [1:0]                                    wb_rd_gnt_i,
    input  logic        [1:0]                                    wb_rd_valid_i,
    input  logic        [1:0][    HF_DATA_W-1:0]                 wb_rd_data_i,
    input  logic        [1:0][    HF_MASK_W-1:0]                 wb_rd_mask_i,
    output logic        [1:0]                                    wbk_valid_o,
    output hf_wbk_t     [1:0]                                    wbk_o,
    input  logic        [1:0]                                    wbk_ready_i,

    // Background sequences
    input  logic        [1:0]                bg_unlock_valid_i,
    input  logic        [1:0][HF_WCTX_W-1:0] bg_unlock_wctx_i,
    output logic        [1:0]                bg_done_valid_o,
    output hf_bg_done_t [1:0]                bg_done_o,

    // Line records and write errors
    output logic         [1:0]                rec_valid_o,
    output hf_corr_rec_t [1:0]                rec_o,
    output logic         [1:0]                wr_err_valid_o,
    output logic         [1:0][HF_HOST_W-1:0] wr_err_host_o,

    // Host side
    input  logic        [1:0] host_open_i,
    output logic        [1:0] match_o,
    output logic        [1:0] host_rsp_valid_o,
    output hf_int_rsp_t [1:0] host_rsp_o
);

  localparam hf_cfg_t Cfg = '{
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
  };

  logic [1:0][1:0] sw_req;
  // The removed-head inputs are tied off, so their ready is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][1:0] disc_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] gnt_valid;
  logic [1:0][HF_HOST_W-1:0] gnt_host;
  logic [1:0] rsp_valid;
  hf_int_rsp_t [1:0] rsp;

  for (genvar s = 0; s < 2; s++) begin : gen_subch
    logic rmw_valid;
    hf_rmw_item_t rmw_item;
    logic rmw_failed_only;
    logic rmw_ready;
    logic skip_valid;
    hf_bg_done_t skip;
    logic skip_ready;

    hf_rdbuf #(
        .Cfg(Cfg)
    ) u_rdbuf (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_ni),
        .r_valid_i              (r_valid_i[s]),
        .r_i                    (r_i[s]),
        .r_ready_o              (r_ready_o[s]),
        .b_valid_i              (b_valid_i[s]),
        .b_i                    (b_i[s]),
        .b_ready_o              (b_ready_o[s]),
        .rd_issue_valid_i       (rd_issue_valid_i[s]),
        .rd_issue_ctx_i         (rd_issue_ctx_i[s]),
        .rd_issue_meta_i        (rd_issue_meta_i[s]),
        .wr_issue_valid_i       (wr_issue_valid_i[s]),
        .wr_issue_ctx_i         (wr_issue_ctx_i[s]),
        .wr_issue_meta_i        (wr_issue_meta_i[s]),
        .wr_issue_line_i        (wr_issue_line_i[s]),
        .rctx_unmatch_valid_o   (rctx_unmatch_valid_o[s]),
        .rctx_unmatch_id_o      (rctx_unmatch_id_o[s]),
        .rctx_free_valid_o      (rctx_free_valid_o[s]),
        .rctx_free_id_o         (rctx_free_id_o[s]),
        .wctx_unmatch_valid_o   (wctx_unmatch_valid_o[s]),
        .wctx_unmatch_id_o      (wctx_unmatch_id_o[s]),
        .wctx_bg_unmatch_valid_o(wctx_bg_unmatch_valid_o[s]),
        .wctx_bg_unmatch_id_o   (wctx_bg_unmatch_id_o[s]),
        .wctx_held_valid_o      (wctx_held_valid_o[s]),
        .wctx_held_id_o         (wctx_held_id_o[s]),
        .wctx_free_valid_o      (wctx_free_valid_o[s]),
        .wctx_free_id_o         (wctx_free_id_o[s]),
        .cpl_sent_valid_o       (cpl_sent_valid_o[s]),
        .cpl_sent_host_o        (cpl_sent_host_o[s]),
        .done_valid_o           (done_valid_o[s]),
        .done_entry_o           (done_entry_o[s]),
        .done_host_o            (done_host_o[s]),
        .disc_valid_i           (1'b0),
        .disc_i                 ('0),
        .disc_ready_o           (disc_ready[s]),
        .host_retire_i          ('0),
        .drop_valid_o           (drop_valid_o[s]),
        .drop_entry_o           (drop_entry_o[s]),
        .drop_host_o            (drop_host_o[s]),
        .sw_req_o               (sw_req[s]),
        .sw_gnt_valid_i         (gnt_valid[s]),
        .sw_gnt_host_i          (gnt_host[s]),
        .sw_rsp_valid_o         (rsp_valid[s]),
        .sw_rsp_o               (rsp[s]),
        .rmw_valid_o            (rmw_valid),
        .rmw_o                  (rmw_item),
        .rmw_failed_only_o      (rmw_failed_only),
        .rmw_ready_i            (rmw_ready),
        .skip_valid_i           (skip_valid),
        .skip_i                 (skip),
        .skip_ready_o           (skip_ready),
        .bg_unlock_valid_i      (bg_unlock_valid_i[s]),
        .bg_unlock_wctx_i       (bg_unlock_wctx_i[s]),
        .bg_done_valid_o        (bg_done_valid_o[s]),
        .bg_done_o              (bg_done_o[s]),
        .rec_valid_o            (rec_valid_o[s]),
        .rec_o                  (rec_o[s]),
        .wr_err_valid_o         (wr_err_valid_o[s]),
        .wr_err_host_o          (wr_err_host_o[s])
    );

    hf_rmw #(
        .Cfg(Cfg)
    ) u_rmw (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .in_valid_i      (rmw_valid),
        .in_i            (rmw_item),
        .in_failed_only_i(rmw_failed_only),
        .in_ready_o      (rmw_ready),
        .wb_rd_req_o     (wb_rd_req_o[s]),
        .wb_rd_entry_o   (wb_rd_entry_o[s]),
        .wb_rd_gnt_i     (wb_rd_gnt_i[s]),
        .wb_rd_valid_i   (wb_rd_valid_i[s]),
        .wb_rd_data_i    (wb_rd_data_i[s]),
        .wb_rd_mask_i    (wb_rd_mask_i[s]),
        .wbk_valid_o     (wbk_valid_o[s]),
        .wbk_o           (wbk_o[s]),
        .wbk_ready_i     (wbk_ready_i[s]),
        .skip_valid_o    (skip_valid),
        .skip_o          (skip),
        .skip_ready_i    (skip_ready)
    );
  end

  hf_rsp_switch #(
      .Cfg(Cfg)
  ) u_switch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (sw_req),
      .host_open_i     (host_open_i),
      .gnt_valid_o     (gnt_valid),
      .gnt_host_o      (gnt_host),
      .match_o         (match_o),
      .rsp_valid_i     (rsp_valid),
      .rsp_i           (rsp),
      .host_rsp_valid_o(host_rsp_valid_o),
      .host_rsp_o      (host_rsp_o)
  );

endmodule
