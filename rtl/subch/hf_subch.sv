// Subchannel slice

module hf_subch
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and rank state
    input hf_rt_cfg_t                    rt_cfg_i,
    input hf_rank_state_t [HF_RANKS-1:0] rank_i,

    // Host queues
    input  logic     [Cfg.NumHosts-1:0] q_push_i,
    input  hf_desc_t [Cfg.NumHosts-1:0] q_desc_i,
    output logic     [Cfg.NumHosts-1:0] q_ready_o,

    // Hosts retiring their work, in port reset or fatal
    input logic [Cfg.NumHosts-1:0] host_retire_i,
    input logic [Cfg.NumHosts-1:0] host_drain_i,

    // Write buffer port
    output logic [          1:0]                 wb_rd_req_o,
    output logic [          1:0][HF_ENTRY_W-1:0] wb_rd_entry_o,
    input  logic [          1:0]                 wb_rd_gnt_i,
    input  logic                                 wb_rd_valid_i,
    input  logic                                 wb_rd_src_i,
    input  logic [HF_DATA_W-1:0]                 wb_rd_data_i,
    input  logic [HF_MASK_W-1:0]                 wb_rd_mask_i,

    // Memory access complete
    output logic [1:0]                 done_valid_o,
    output logic [1:0][HF_ENTRY_W-1:0] done_entry_o,

    // Response switch
    output logic        [Cfg.NumHosts-1:0] sw_req_o,
    input  logic                           sw_gnt_valid_i,
    input  logic        [   HF_HOST_W-1:0] sw_gnt_host_i,
    output logic                           sw_rsp_valid_o,
    output hf_int_rsp_t                    sw_rsp_o,

    // AXI
    output logic       axi_aw_valid_o,
    output hf_axi_ax_t axi_aw_o,
    input  logic       axi_aw_ready_i,
    output logic       axi_w_valid_o,
    output hf_axi_w_t  axi_w_o,
    input  logic       axi_w_ready_i,
    input  logic       axi_b_valid_i,
    input  hf_axi_b_t  axi_b_i,
    output logic       axi_b_ready_o,
    output logic       axi_ar_valid_o,
    output hf_axi_ax_t axi_ar_o,
    input  logic       axi_ar_ready_i,
    input  logic       axi_r_valid_i,
    input  hf_axi_r_t  axi_r_i,
    output logic       axi_r_ready_o,

    // Corrected, uncorrectable and AXI error lines
    output logic         rec_valid_o,
    output hf_corr_rec_t rec_o,
    output logic                 wr_err_valid_o,
    output logic [HF_HOST_W-1:0] wr_err_host_o,

    // Error injection aimed at this subchannel
    input  logic inj_hit_i,
    output logic inj_fired_o
);

  localparam int unsigned SrcSched = 0;
  localparam int unsigned SrcMerge = 1;

  logic rd_issue_valid;
  logic [HF_RCTX_W-1:0] rd_issue_ctx;
  hf_rd_meta_t rd_issue_meta;
  logic wr_issue_valid;
  logic [HF_WCTX_W-1:0] wr_issue_ctx;
  hf_wr_meta_t wr_issue_meta;

  logic rctx_unmatch_valid;
  logic [HF_RCTX_W-1:0] rctx_unmatch_id;
  logic rctx_free_valid;
  logic [HF_RCTX_W-1:0] rctx_free_id;
  logic wctx_unmatch_valid;
  logic [HF_WCTX_W-1:0] wctx_unmatch_id;
  logic wctx_free_valid;
  logic [HF_WCTX_W-1:0] wctx_free_id;

  logic rmw_valid;
  hf_rmw_item_t rmw_item;
  logic rmw_ready;
  logic wbk_valid;
  hf_wbk_t wbk;
  logic wbk_ready;

  logic disc_valid;
  hf_desc_t disc;
  logic [Cfg.NumHosts-1:0] disc_ready;

  // Split write buffer returns by source
  logic sched_wb_valid;
  logic merge_wb_valid;

  assign sched_wb_valid = wb_rd_valid_i && (wb_rd_src_i == 1'(SrcSched));
  assign merge_wb_valid = wb_rd_valid_i && (wb_rd_src_i == 1'(SrcMerge));

  hf_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rt_cfg_i            (rt_cfg_i),
      .rank_i              (rank_i),
      .q_push_i            (q_push_i),
      .q_desc_i            (q_desc_i),
      .q_ready_o           (q_ready_o),
      .host_retire_i       (host_retire_i),
      .host_drain_i        (host_drain_i),
      .disc_valid_o        (disc_valid),
      .disc_o              (disc),
      .disc_ready_i        (disc_ready),
      .wb_rd_req_o         (wb_rd_req_o[SrcSched]),
      .wb_rd_entry_o       (wb_rd_entry_o[SrcSched]),
      .wb_rd_gnt_i         (wb_rd_gnt_i[SrcSched]),
      .wb_rd_valid_i       (sched_wb_valid),
      .wb_rd_data_i        (wb_rd_data_i),
      .wbk_valid_i         (wbk_valid),
      .wbk_i               (wbk),
      .wbk_ready_o         (wbk_ready),
      .rd_issue_valid_o    (rd_issue_valid),
      .rd_issue_ctx_o      (rd_issue_ctx),
      .rd_issue_meta_o     (rd_issue_meta),
      .wr_issue_valid_o    (wr_issue_valid),
      .wr_issue_ctx_o      (wr_issue_ctx),
      .wr_issue_meta_o     (wr_issue_meta),
      .rctx_unmatch_valid_i(rctx_unmatch_valid),
      .rctx_unmatch_id_i   (rctx_unmatch_id),
      .rctx_free_valid_i   (rctx_free_valid),
      .rctx_free_id_i      (rctx_free_id),
      .wctx_unmatch_valid_i(wctx_unmatch_valid),
      .wctx_unmatch_id_i   (wctx_unmatch_id),
      .wctx_free_valid_i   (wctx_free_valid),
      .wctx_free_id_i      (wctx_free_id),
      .ar_valid_o          (axi_ar_valid_o),
      .ar_o                (axi_ar_o),
      .ar_ready_i          (axi_ar_ready_i),
      .aw_valid_o          (axi_aw_valid_o),
      .aw_o                (axi_aw_o),
      .aw_ready_i          (axi_aw_ready_i),
      .w_valid_o           (axi_w_valid_o),
      .w_o                 (axi_w_o),
      .w_ready_i           (axi_w_ready_i),
      .inj_hit_i           (inj_hit_i),
      .inj_fired_o         (inj_fired_o)
  );

  hf_rdbuf #(
      .Cfg(Cfg)
  ) u_rdbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .r_valid_i           (axi_r_valid_i),
      .r_i                 (axi_r_i),
      .r_ready_o           (axi_r_ready_o),
      .b_valid_i           (axi_b_valid_i),
      .b_i                 (axi_b_i),
      .b_ready_o           (axi_b_ready_o),
      .rd_issue_valid_i    (rd_issue_valid),
      .rd_issue_ctx_i      (rd_issue_ctx),
      .rd_issue_meta_i     (rd_issue_meta),
      .wr_issue_valid_i    (wr_issue_valid),
      .wr_issue_ctx_i      (wr_issue_ctx),
      .wr_issue_meta_i     (wr_issue_meta),
      .rctx_unmatch_valid_o(rctx_unmatch_valid),
      .rctx_unmatch_id_o   (rctx_unmatch_id),
      .rctx_free_valid_o   (rctx_free_valid),
      .rctx_free_id_o      (rctx_free_id),
      .wctx_unmatch_valid_o(wctx_unmatch_valid),
      .wctx_unmatch_id_o   (wctx_unmatch_id),
      .wctx_free_valid_o   (wctx_free_valid),
      .wctx_free_id_o      (wctx_free_id),
      .done_valid_o        (done_valid_o),
      .done_entry_o        (done_entry_o),
      .disc_valid_i        (disc_valid),
      .disc_i              (disc),
      .disc_ready_o        (disc_ready),
      .host_retire_i       (host_retire_i),
      .sw_req_o            (sw_req_o),
      .sw_gnt_valid_i      (sw_gnt_valid_i),
      .sw_gnt_host_i       (sw_gnt_host_i),
      .sw_rsp_valid_o      (sw_rsp_valid_o),
      .sw_rsp_o            (sw_rsp_o),
      .rmw_valid_o         (rmw_valid),
      .rmw_o               (rmw_item),
      .rmw_ready_i         (rmw_ready),
      .rec_valid_o         (rec_valid_o),
      .rec_o               (rec_o),
      .wr_err_valid_o      (wr_err_valid_o),
      .wr_err_host_o       (wr_err_host_o)
  );

  hf_rmw #(
      .Cfg(Cfg)
  ) u_rmw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (rmw_valid),
      .in_i         (rmw_item),
      .in_ready_o   (rmw_ready),
      .wb_rd_req_o  (wb_rd_req_o[SrcMerge]),
      .wb_rd_entry_o(wb_rd_entry_o[SrcMerge]),
      .wb_rd_gnt_i  (wb_rd_gnt_i[SrcMerge]),
      .wb_rd_valid_i(merge_wb_valid),
      .wb_rd_data_i (wb_rd_data_i),
      .wb_rd_mask_i (wb_rd_mask_i),
      .wbk_valid_o  (wbk_valid),
      .wbk_o        (wbk),
      .wbk_ready_i  (wbk_ready)
  );

endmodule
