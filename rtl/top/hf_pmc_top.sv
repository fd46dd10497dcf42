// Hoarfrost-PMC top level

module hf_pmc_top
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_BUILD,
    parameter type req_t = hf_host_req_t,
    parameter type rsp_t = hf_host_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Host ports
    input  logic [Cfg.NumHosts-1:0] host_req_valid_i,
    input  req_t [Cfg.NumHosts-1:0] host_req_i,
    output logic [Cfg.NumHosts-1:0] host_req_credit_o,
    output logic [Cfg.NumHosts-1:0] host_rsp_valid_o,
    output rsp_t [Cfg.NumHosts-1:0] host_rsp_o,
    input  logic [Cfg.NumHosts-1:0] host_rsp_credit_i,
    output logic [Cfg.NumHosts-1:0] host_fatal_o,
    input  logic [Cfg.NumHosts-1:0] host_port_rst_i,
    output logic [Cfg.NumHosts-1:0] host_port_rst_done_o,

    // Subchannel ports
    output logic       [Cfg.NumSubch-1:0] axi_aw_valid_o,
    output hf_axi_ax_t [Cfg.NumSubch-1:0] axi_aw_o,
    input  logic       [Cfg.NumSubch-1:0] axi_aw_ready_i,
    output logic       [Cfg.NumSubch-1:0] axi_w_valid_o,
    output hf_axi_w_t  [Cfg.NumSubch-1:0] axi_w_o,
    input  logic       [Cfg.NumSubch-1:0] axi_w_ready_i,
    input  logic       [Cfg.NumSubch-1:0] axi_b_valid_i,
    input  hf_axi_b_t  [Cfg.NumSubch-1:0] axi_b_i,
    output logic       [Cfg.NumSubch-1:0] axi_b_ready_o,
    output logic       [Cfg.NumSubch-1:0] axi_ar_valid_o,
    output hf_axi_ax_t [Cfg.NumSubch-1:0] axi_ar_o,
    input  logic       [Cfg.NumSubch-1:0] axi_ar_ready_i,
    input  logic       [Cfg.NumSubch-1:0] axi_r_valid_i,
    input  hf_axi_r_t  [Cfg.NumSubch-1:0] axi_r_i,
    output logic       [Cfg.NumSubch-1:0] axi_r_ready_o,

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

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumSubch = Cfg.NumSubch;

  hf_rt_cfg_t rt_cfg;
  hf_rank_state_t [HF_RANKS-1:0] rank_state[NumSubch];
  hf_rank_state_t [NumSubch-1:0][HF_RANKS-1:0] rank_state_all;
  logic [NumSubch-1:0] inj_hit;
  logic [NumSubch-1:0] inj_fired;

  // Error manager state read through the register block
  logic evq_valid;
  hf_event_t evq_head;
  logic evq_overflow;
  logic [6:0] evq_count;
  logic [8:0] poison_count;
  logic poison_full;
  logic [HF_APB_DATA_W-1:0] stat_data;
  logic [NumSubch-1:0][HF_RANKS-1:0] failed;
  logic [NumSubch-1:0][HF_RANKS-1:0][HF_DEV_W-1:0] failed_dev;
  logic [NumSubch-1:0] corr_rec_valid;
  hf_corr_rec_t [NumSubch-1:0] corr_rec;
  logic [NumSubch-1:0] line_rec_valid;
  logic [NumSubch-1:0] wr_err_valid;
  logic [NumSubch-1:0][HF_HOST_W-1:0] wr_err_host;
  logic [NumHosts-1:0] host_rst_active;

  // Sparing state of every rank
  logic [NumSubch-1:0][HF_RANKS-1:0] spare_busy;
  logic [NumSubch-1:0][HF_RANKS-1:0] spare_stopped;
  logic [NumSubch-1:0][HF_RANKS-1:0] spare_spared;
  logic [NumSubch-1:0][HF_RANKS-1:0][HF_RANK_LINE_W-1:0] spare_watermark;
  logic [NumSubch-1:0][HF_RANKS-1:0][HF_SPARE_WINDOW_W-1:0] spare_window;

  // Scrubber and sparing engine ports and status
  logic [NumSubch-1:0] spare_bg_valid;
  hf_bg_req_t [NumSubch-1:0] spare_bg;
  logic [NumSubch-1:0] spare_bg_ready;
  logic [NumSubch-1:0] spare_done_valid;
  logic [NumSubch-1:0] scrub_bg_valid;
  hf_bg_req_t [NumSubch-1:0] scrub_bg;
  logic [NumSubch-1:0] scrub_bg_ready;
  logic [NumSubch-1:0] scrub_done_valid;
  logic [NumSubch-1:0][HF_SUB_LINE_W-1:0] scrub_patrol;
  logic [NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_done_count;
  logic [NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_written_count;
  logic [NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_err_count;
  logic [NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_drop_count;
  logic spare_valid;
  hf_spare_req_t spare;
  logic spare_ready;
  logic spare_event_valid;
  hf_event_t spare_event;

  // Extent manager and sparing events
  localparam int unsigned ErrEvSrc = 2;
  hf_ext_status_t ext_status;
  logic ext_event_valid;
  hf_event_t ext_event;

  // Lay out failed ranks in erasure mode, and spared lines below the watermark
  for (genvar s = 0; s < NumSubch; s++) begin : g_rank
    for (genvar r = 0; r < HF_RANKS; r++) begin : g_r
      assign rank_state[s][r].failed    = failed[s][r];
      assign rank_state[s][r].dev       = failed_dev[s][r];
      assign rank_state[s][r].spared    = spare_spared[s][r];
      assign rank_state[s][r].watermark = spare_watermark[s][r];
      assign rank_state[s][r].window    = spare_window[s][r];
    end
    assign rank_state_all[s] = rank_state[s];
  end

  // Register block
  logic ext_cmd_valid;
  hf_ext_cmd_t ext_cmd;
  logic evq_pop;
  logic stat_rd;
  logic [1:0] stat_sel;
  logic [8:0] stat_idx;

  // Count lines without demand scrubs, whose host reads were counted already
  for (genvar s = 0; s < NumSubch; s++) begin : g_line_rec
    assign line_rec_valid[s] = corr_rec_valid[s] && !corr_rec[s].demand;
  end

  hf_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (apb_psel_i),
      .penable_i        (apb_penable_i),
      .pwrite_i         (apb_pwrite_i),
      .paddr_i          (apb_paddr_i),
      .pwdata_i         (apb_pwdata_i),
      .prdata_o         (apb_prdata_o),
      .pready_o         (apb_pready_o),
      .pslverr_o        (apb_pslverr_o),
      .rt_cfg_o         (rt_cfg),
      .inj_fired_i      (|inj_fired),
      .host_fatal_i     (host_fatal_o),
      .host_rst_active_i(host_rst_active),
      .host_rst_done_i  (host_port_rst_done_o),
      .ext_cmd_valid_o  (ext_cmd_valid),
      .ext_cmd_o        (ext_cmd),
      .ext_status_i     (ext_status),
      .evq_valid_i      (evq_valid),
      .evq_head_i       (evq_head),
      .evq_overflow_i   (evq_overflow),
      .evq_count_i      (evq_count),
      .evq_pop_o        (evq_pop),
      .poison_count_i   (poison_count),
      .poison_full_i    (poison_full),
      .corr_valid_i     (line_rec_valid),
      .corr_rec_i       (corr_rec),
      .rank_i           (rank_state_all),
      .spare_busy_i     (spare_busy),
      .spare_stopped_i  (spare_stopped),
      .scrub_patrol_i   (scrub_patrol),
      .scrub_done_i     (scrub_done_count),
      .scrub_written_i  (scrub_written_count),
      .scrub_err_i      (scrub_err_count),
      .scrub_drop_i     (scrub_drop_count),
      .stat_rd_o        (stat_rd),
      .stat_sel_o       (stat_sel),
      .stat_idx_o       (stat_idx),
      .stat_data_i      (stat_data)
  );

  // Aim the injection at one subchannel so that the slices stay identical
  for (genvar s = 0; s < NumSubch; s++) begin : g_inj
    assign inj_hit[s] = rt_cfg.inj.en && (rt_cfg.inj.subch == HF_SUBCH_W'(s));
  end

  // Pool map
  logic pool_ready;
  logic perm_wr_valid;
  logic [HF_PERM_ADDR_W-1:0] perm_wr_addr;
  logic [HF_PERM_WORD_W-1:0] perm_wr_mask;
  logic [NumHosts-1:0][HF_PERM_WORD_W-1:0] perm_wr_data;
  logic revoke_valid;
  logic [HF_EXT_W-1:0] revoke_ext;
  logic snap_start;
  logic [NumHosts-1:0] snap_hosts;
  logic snap_empty;
  logic [NumHosts-1:0] snap_holders;

  hf_pool_map #(
      .Cfg(Cfg)
  ) u_pool_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_o          (pool_ready),
      .perm_wr_valid_o  (perm_wr_valid),
      .perm_wr_addr_o   (perm_wr_addr),
      .perm_wr_mask_o   (perm_wr_mask),
      .perm_wr_data_o   (perm_wr_data),
      .revoke_valid_o   (revoke_valid),
      .revoke_ext_o     (revoke_ext),
      .cmd_valid_i      (ext_cmd_valid),
      .cmd_i            (ext_cmd),
      .release_timeout_i(rt_cfg.release_timeout),
      .status_o         (ext_status),
      .event_valid_o    (ext_event_valid),
      .event_o          (ext_event),
      .snap_start_o     (snap_start),
      .snap_hosts_o     (snap_hosts),
      .snap_empty_i     (snap_empty),
      .snap_holders_i   (snap_holders)
  );

  // Tracker
  logic [NumHosts-1:0] trk_offer_valid;
  logic [NumHosts-1:0][HF_ENTRY_W-1:0] trk_offer_entry;
  logic [NumHosts-1:0] trk_take;
  logic [NumHosts-1:0][HF_DATA_W-1:0] trk_take_data;
  logic [NumHosts-1:0][HF_MASK_W-1:0] trk_take_mask;
  logic [NumSubch-1:0][1:0] wb_rd_req;
  logic [NumSubch-1:0][1:0][HF_ENTRY_W-1:0] wb_rd_entry;
  logic [NumSubch-1:0][1:0] wb_rd_gnt;
  logic [NumSubch-1:0] wb_rd_valid;
  logic [NumSubch-1:0] wb_rd_src;
  logic [NumSubch-1:0][HF_DATA_W-1:0] wb_rd_data;
  logic [NumSubch-1:0][HF_MASK_W-1:0] wb_rd_mask;
  logic [NumSubch-1:0][1:0] done_valid;
  logic [NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry;
  logic [NumSubch-1:0][1:0][HF_HOST_W-1:0] done_host;
  logic [NumSubch-1:0] drop_valid;
  logic [NumSubch-1:0][HF_ENTRY_W-1:0] drop_entry;
  logic [NumSubch-1:0][HF_HOST_W-1:0] drop_host;

  hf_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .offer_valid_o (trk_offer_valid),
      .offer_entry_o (trk_offer_entry),
      .take_i        (trk_take),
      .take_data_i   (trk_take_data),
      .take_mask_i   (trk_take_mask),
      .rd_req_i      (wb_rd_req),
      .rd_entry_i    (wb_rd_entry),
      .rd_gnt_o      (wb_rd_gnt),
      .rd_valid_o    (wb_rd_valid),
      .rd_src_o      (wb_rd_src),
      .rd_data_o     (wb_rd_data),
      .rd_mask_o     (wb_rd_mask),
      .done_valid_i  (done_valid),
      .done_entry_i  (done_entry),
      .done_host_i   (done_host),
      .drop_valid_i  (drop_valid),
      .drop_entry_i  (drop_entry),
      .drop_host_i   (drop_host),
      .snap_start_i  (snap_start),
      .snap_hosts_i  (snap_hosts),
      .snap_empty_o  (snap_empty),
      .snap_holders_o(snap_holders)
  );

  // Host slices
  logic [NumHosts-1:0] q_push;
  logic [NumHosts-1:0][HF_SUBCH_W-1:0] q_subch;
  hf_desc_t [NumHosts-1:0] q_desc;
  logic [NumHosts-1:0][NumSubch-1:0] host_q_ready;
  logic [NumHosts-1:0] sw_open;
  logic [NumHosts-1:0] sw_match;
  logic [NumHosts-1:0] sw_host_rsp_valid;
  hf_int_rsp_t [NumHosts-1:0] sw_host_rsp;
  logic [NumHosts-1:0] viol_valid;
  hf_viol_t [NumHosts-1:0] viol;
  logic [NumHosts-1:0] host_retire;
  logic [NumHosts-1:0] host_drain;


  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    hf_host #(
        .Cfg  (Cfg),
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_host (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .host_id_i         (HF_HOST_W'(h)),
        .req_valid_i       (host_req_valid_i[h]),
        .req_i             (host_req_i[h]),
        .req_credit_o      (host_req_credit_o[h]),
        .rsp_valid_o       (host_rsp_valid_o[h]),
        .rsp_o             (host_rsp_o[h]),
        .rsp_credit_i      (host_rsp_credit_i[h]),
        .fatal_o           (host_fatal_o[h]),
        .port_rst_i        (host_port_rst_i[h]),
        .port_rst_done_o   (host_port_rst_done_o[h]),
        .port_rst_active_o (host_rst_active[h]),
        .retire_o          (host_retire[h]),
        .drain_o           (host_drain[h]),
        .enable_i          (pool_ready),
        .window_i          (rt_cfg.window[h]),
        .timeout_prescale_i(rt_cfg.timeout_prescale),
        .timeout_ticks_i   (rt_cfg.timeout_ticks),
        .port_rst_req_i    (rt_cfg.port_rst_req[h]),
        .port_rst_drain_i  (rt_cfg.port_rst_drain[h]),
        .perm_wr_valid_i   (perm_wr_valid),
        .perm_wr_addr_i    (perm_wr_addr),
        .perm_wr_data_i    (perm_wr_data[h]),
        .perm_wr_mask_i    (perm_wr_mask),
        .revoke_valid_i    (revoke_valid),
        .revoke_ext_i      (revoke_ext),
        .trk_offer_valid_i (trk_offer_valid[h]),
        .trk_offer_entry_i (trk_offer_entry[h]),
        .trk_take_o        (trk_take[h]),
        .trk_take_data_o   (trk_take_data[h]),
        .trk_take_mask_o   (trk_take_mask[h]),
        .q_ready_i         (host_q_ready[h]),
        .q_push_o          (q_push[h]),
        .q_subch_o         (q_subch[h]),
        .q_desc_o          (q_desc[h]),
        .sw_open_o         (sw_open[h]),
        .sw_match_i        (sw_match[h]),
        .sw_rsp_valid_i    (sw_host_rsp_valid[h]),
        .sw_rsp_i          (sw_host_rsp[h]),
        .viol_valid_o      (viol_valid[h]),
        .viol_o            (viol[h])
    );
  end

  // Background ports of the subchannel slices
  logic [NumSubch-1:0] bg_valid;
  hf_bg_req_t [NumSubch-1:0] bg_req;
  logic [NumSubch-1:0] bg_ready;
  logic [NumSubch-1:0] bg_done_valid;
  hf_bg_done_t [NumSubch-1:0] bg_done;
  logic [NumSubch-1:0] bg_unlock_valid;
  logic [NumSubch-1:0][HF_WCTX_W-1:0] bg_unlock_wctx;

  // Subchannel slices
  logic [NumSubch-1:0][NumHosts-1:0] subch_q_push;
  logic [NumSubch-1:0][NumHosts-1:0] subch_q_ready;
  logic [NumSubch-1:0][NumHosts-1:0] sw_req;
  logic [NumSubch-1:0] sw_gnt_valid;
  logic [NumSubch-1:0][HF_HOST_W-1:0] sw_gnt_host;
  logic [NumSubch-1:0] sw_rsp_valid;
  hf_int_rsp_t [NumSubch-1:0] sw_rsp;

  for (genvar s = 0; s < NumSubch; s++) begin : g_subch
    for (genvar h = 0; h < NumHosts; h++) begin : g_q
      assign subch_q_push[s][h] = q_push[h] && (q_subch[h] == HF_SUBCH_W'(s));
      assign host_q_ready[h][s] = subch_q_ready[s][h];
    end

    hf_subch #(
        .Cfg(Cfg)
    ) u_subch (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .rt_cfg_i         (rt_cfg),
        .rank_i           (rank_state[s]),
        .q_push_i         (subch_q_push[s]),
        .q_desc_i         (q_desc),
        .q_ready_o        (subch_q_ready[s]),
        .host_retire_i    (host_retire),
        .host_drain_i     (host_drain),
        .host_open_i      (sw_open),
        .wb_rd_req_o      (wb_rd_req[s]),
        .wb_rd_entry_o    (wb_rd_entry[s]),
        .wb_rd_gnt_i      (wb_rd_gnt[s]),
        .wb_rd_valid_i    (wb_rd_valid[s]),
        .wb_rd_src_i      (wb_rd_src[s]),
        .wb_rd_data_i     (wb_rd_data[s]),
        .wb_rd_mask_i     (wb_rd_mask[s]),
        .done_valid_o     (done_valid[s]),
        .done_entry_o     (done_entry[s]),
        .done_host_o      (done_host[s]),
        .drop_valid_o     (drop_valid[s]),
        .drop_entry_o     (drop_entry[s]),
        .drop_host_o      (drop_host[s]),
        .sw_req_o         (sw_req[s]),
        .sw_gnt_valid_i   (sw_gnt_valid[s]),
        .sw_gnt_host_i    (sw_gnt_host[s]),
        .sw_rsp_valid_o   (sw_rsp_valid[s]),
        .sw_rsp_o         (sw_rsp[s]),
        .axi_aw_valid_o   (axi_aw_valid_o[s]),
        .axi_aw_o         (axi_aw_o[s]),
        .axi_aw_ready_i   (axi_aw_ready_i[s]),
        .axi_w_valid_o    (axi_w_valid_o[s]),
        .axi_w_o          (axi_w_o[s]),
        .axi_w_ready_i    (axi_w_ready_i[s]),
        .axi_b_valid_i    (axi_b_valid_i[s]),
        .axi_b_i          (axi_b_i[s]),
        .axi_b_ready_o    (axi_b_ready_o[s]),
        .axi_ar_valid_o   (axi_ar_valid_o[s]),
        .axi_ar_o         (axi_ar_o[s]),
        .axi_ar_ready_i   (axi_ar_ready_i[s]),
        .axi_r_valid_i    (axi_r_valid_i[s]),
        .axi_r_i          (axi_r_i[s]),
        .axi_r_ready_o    (axi_r_ready_o[s]),
        .rec_valid_o      (corr_rec_valid[s]),
        .rec_o            (corr_rec[s]),
        .wr_err_valid_o   (wr_err_valid[s]),
        .wr_err_host_o    (wr_err_host[s]),
        .inj_hit_i        (inj_hit[s]),
        .inj_fired_o      (inj_fired[s]),
        .bg_valid_i       (bg_valid[s]),
        .bg_i             (bg_req[s]),
        .bg_ready_o       (bg_ready[s]),
        .bg_done_valid_o  (bg_done_valid[s]),
        .bg_done_o        (bg_done[s]),
        .bg_unlock_valid_i(bg_unlock_valid[s]),
        .bg_unlock_wctx_i (bg_unlock_wctx[s])
    );

`ifndef SYNTHESIS
    // Count line records for the testbench, which compares them with the model
    logic [31:0] corr_lines_q;
    logic [31:0] uncorr_lines_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        corr_lines_q   <= '0;
        uncorr_lines_q <= '0;
      end else if (corr_rec_valid[s]) begin
        if (corr_rec[s].uncorr) uncorr_lines_q <= uncorr_lines_q + 32'd1;
        else corr_lines_q <= corr_lines_q + 32'd1;
      end
    end
`endif
  end

  // Response switch
  hf_rsp_switch #(
      .Cfg(Cfg)
  ) u_rsp_switch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (sw_req),
      .host_open_i     (sw_open),
      .gnt_valid_o     (sw_gnt_valid),
      .gnt_host_o      (sw_gnt_host),
      .match_o         (sw_match),
      .rsp_valid_i     (sw_rsp_valid),
      .rsp_i           (sw_rsp),
      .host_rsp_valid_o(sw_host_rsp_valid),
      .host_rsp_o      (sw_host_rsp)
  );

  // Background engines and their arbiters
  for (genvar s = 0; s < NumSubch; s++) begin : g_bg_arb
    hf_bg_arb u_bg_arb (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .spare_valid_i     (spare_bg_valid[s]),
        .spare_i           (spare_bg[s]),
        .spare_ready_o     (spare_bg_ready[s]),
        .spare_done_valid_o(spare_done_valid[s]),
        .scrub_valid_i     (scrub_bg_valid[s]),
        .scrub_i           (scrub_bg[s]),
        .scrub_ready_o     (scrub_bg_ready[s]),
        .scrub_done_valid_o(scrub_done_valid[s]),
        .bg_valid_o        (bg_valid[s]),
        .bg_o              (bg_req[s]),
        .bg_ready_i        (bg_ready[s]),
        .bg_done_valid_i   (bg_done_valid[s]),
        .bg_done_i         (bg_done[s])
    );
  end

  if (Cfg.ScrubEn) begin : g_scrub
    hf_scrubber #(
        .Cfg(Cfg)
    ) u_scrubber (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rt_cfg_i       (rt_cfg),
        .rec_valid_i    (corr_rec_valid),
        .rec_i          (corr_rec),
        .bg_valid_o     (scrub_bg_valid),
        .bg_o           (scrub_bg),
        .bg_ready_i     (scrub_bg_ready),
        .done_valid_i   (scrub_done_valid),
        .done_i         (bg_done),
        .patrol_o       (scrub_patrol),
        .done_count_o   (scrub_done_count),
        .written_count_o(scrub_written_count),
        .err_count_o    (scrub_err_count),
        .drop_count_o   (scrub_drop_count)
    );
  end else begin : g_no_scrub
    logic unused_scrub;
    assign unused_scrub        = ^{scrub_bg_ready, scrub_done_valid};
    assign scrub_bg_valid      = '0;
    assign scrub_bg            = '0;
    assign scrub_patrol        = '0;
    assign scrub_done_count    = '0;
    assign scrub_written_count = '0;
    assign scrub_err_count     = '0;
    assign scrub_drop_count    = '0;
  end

  if (Cfg.SparingEn) begin : g_spare
    hf_sparing #(
        .Cfg(Cfg)
    ) u_sparing (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rt_cfg_i      (rt_cfg),
        .spare_valid_i (spare_valid),
        .spare_i       (spare),
        .spare_ready_o (spare_ready),
        .bg_valid_o    (spare_bg_valid),
        .bg_o          (spare_bg),
        .bg_ready_i    (spare_bg_ready),
        .done_valid_i  (spare_done_valid),
        .done_i        (bg_done),
        .unlock_valid_o(bg_unlock_valid),
        .unlock_wctx_o (bg_unlock_wctx),
        .spared_o      (spare_spared),
        .watermark_o   (spare_watermark),
        .window_o      (spare_window),
        .busy_o        (spare_busy),
        .stopped_o     (spare_stopped),
        .event_valid_o (spare_event_valid),
        .event_o       (spare_event)
    );
  end else begin : g_no_spare
    // Take and drop sparing starts, so that a failed rank stays degraded
    logic unused_spare;
    assign unused_spare      = ^{spare_bg_ready, spare_done_valid, spare_valid, spare};
    assign spare_ready       = 1'b1;
    assign spare_bg_valid    = '0;
    assign spare_bg          = '0;
    assign bg_unlock_valid   = '0;
    assign bg_unlock_wctx    = '0;
    assign spare_spared      = '0;
    assign spare_watermark   = '0;
    assign spare_window      = '0;
    assign spare_busy        = '0;
    assign spare_stopped     = '0;
    assign spare_event_valid = 1'b0;
    assign spare_event       = '0;
  end

  // Error manager
  logic [ErrEvSrc-1:0] ev_valid;
  hf_event_t [ErrEvSrc-1:0] ev;

  assign ev_valid = {spare_event_valid, ext_event_valid};
  assign ev = {spare_event, ext_event};

  hf_err_mgr #(
      .Cfg     (Cfg),
      .NumEvSrc(ErrEvSrc)
  ) u_err_mgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rt_cfg_i      (rt_cfg),
      .rec_valid_i   (corr_rec_valid),
      .rec_i         (corr_rec),
      .wr_err_valid_i(wr_err_valid),
      .wr_err_host_i (wr_err_host),
      .viol_valid_i  (viol_valid),
      .viol_i        (viol),
      .ev_valid_i    (ev_valid),
      .ev_i          (ev),
      .failed_o      (failed),
      .failed_dev_o  (failed_dev),
      .spare_valid_o (spare_valid),
      .spare_o       (spare),
      .spare_ready_i (spare_ready),
      .evq_pop_i     (evq_pop),
      .evq_valid_o   (evq_valid),
      .evq_head_o    (evq_head),
      .evq_overflow_o(evq_overflow),
      .evq_count_o   (evq_count),
      .poison_count_o(poison_count),
      .poison_full_o (poison_full),
      .stat_rd_i     (stat_rd),
      .stat_sel_i    (stat_sel),
      .stat_idx_i    (stat_idx),
      .stat_data_o   (stat_data),
      .msi_valid_o   (msi_valid_o),
      .msi_data_o    (msi_data_o),
      .msi_ready_i   (msi_ready_i)
  );

`ifndef SYNTHESIS
  // Assertions
  for (genvar h = 0; h < NumHosts; h++) begin : g_host_assert
    a_no_credit_in_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !host_req_credit_o[h]);
    a_no_credit_in_port_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_rst_active[h] |-> !host_req_credit_o[h] && !host_rsp_valid_o[h]);
    a_no_rsp_fatal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_fatal_o[h] |-> !host_req_credit_o[h]);
  end
  a_apb_access_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && apb_penable_i |-> apb_pready_o);
`endif

endmodule
