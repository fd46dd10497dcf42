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

  // Settings held by the register block once it is built
  localparam hf_rt_cfg_t RtCfgDefault = hf_default_rt_cfg(Cfg);

  hf_rt_cfg_t rt_cfg;
  hf_rank_state_t [HF_RANKS-1:0] rank_state[NumSubch];

  assign rt_cfg = RtCfgDefault;

  for (genvar s = 0; s < NumSubch; s++) begin : g_rank
    assign rank_state[s] = '0;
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

  hf_pool_map #(
      .Cfg(Cfg)
  ) u_pool_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (pool_ready),
      .perm_wr_valid_o(perm_wr_valid),
      .perm_wr_addr_o (perm_wr_addr),
      .perm_wr_mask_o (perm_wr_mask),
      .perm_wr_data_o (perm_wr_data),
      .revoke_valid_o (revoke_valid),
      .revoke_ext_o   (revoke_ext),
      .snap_start_o   (snap_start),
      .snap_hosts_o   (snap_hosts),
      .snap_empty_i   (snap_empty)
  );

  // Tracker
  logic [NumHosts-1:0] trk_offer_valid;
  logic [NumHosts-1:0][HF_ENTRY_W-1:0] trk_offer_entry;
  logic [NumHosts-1:0] trk_take;
  logic [NumHosts-1:0][HF_DATA_W-1:0] trk_take_data;
  logic [NumHosts-1:0][HF_MASK_W-1:0] trk_take_mask;
  logic [NumHosts-1:0] trk_free_valid;
  logic [NumHosts-1:0][HF_ENTRY_W-1:0] trk_free_entry;
  logic [NumSubch-1:0][1:0] wb_rd_req;
  logic [NumSubch-1:0][1:0][HF_ENTRY_W-1:0] wb_rd_entry;
  logic [NumSubch-1:0][1:0] wb_rd_gnt;
  logic [NumSubch-1:0] wb_rd_valid;
  logic [NumSubch-1:0] wb_rd_src;
  logic [NumSubch-1:0][HF_DATA_W-1:0] wb_rd_data;
  logic [NumSubch-1:0][HF_MASK_W-1:0] wb_rd_mask;
  logic [NumSubch-1:0][1:0] done_valid;
  logic [NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry;

  hf_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offer_valid_o(trk_offer_valid),
      .offer_entry_o(trk_offer_entry),
      .take_i       (trk_take),
      .take_data_i  (trk_take_data),
      .take_mask_i  (trk_take_mask),
      .free_valid_i (trk_free_valid),
      .free_entry_i (trk_free_entry),
      .rd_req_i     (wb_rd_req),
      .rd_entry_i   (wb_rd_entry),
      .rd_gnt_o     (wb_rd_gnt),
      .rd_valid_o   (wb_rd_valid),
      .rd_src_o     (wb_rd_src),
      .rd_data_o    (wb_rd_data),
      .rd_mask_o    (wb_rd_mask),
      .done_valid_i (done_valid),
      .done_entry_i (done_entry),
      .snap_start_i (snap_start),
      .snap_hosts_i (snap_hosts),
      .snap_empty_o (snap_empty)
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
  logic [NumHosts-1:0] violation;
  logic [NumHosts-1:0] host_retire;
  logic [NumHosts-1:0] host_drain;

  // Port state for the register block (HOST_STATUS)
  logic [NumHosts-1:0] host_rst_active;

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    hf_host #(
        .Cfg   (Cfg),
        .req_t (req_t),
        .rsp_t (rsp_t),
        .HostId(h)
    ) u_host (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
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
        .trk_free_valid_o  (trk_free_valid[h]),
        .trk_free_entry_o  (trk_free_entry[h]),
        .q_ready_i         (host_q_ready[h]),
        .q_push_o          (q_push[h]),
        .q_subch_o         (q_subch[h]),
        .q_desc_o          (q_desc[h]),
        .sw_open_o         (sw_open[h]),
        .sw_match_i        (sw_match[h]),
        .sw_rsp_valid_i    (sw_host_rsp_valid[h]),
        .sw_rsp_i          (sw_host_rsp[h]),
        .violation_o       (violation[h])
    );
  end

  // Subchannel slices
  logic [NumSubch-1:0][NumHosts-1:0] subch_q_push;
  logic [NumSubch-1:0][NumHosts-1:0] subch_q_ready;
  logic [NumSubch-1:0][NumHosts-1:0] sw_req;
  logic [NumSubch-1:0] sw_gnt_valid;
  logic [NumSubch-1:0][HF_HOST_W-1:0] sw_gnt_host;
  logic [NumSubch-1:0] sw_rsp_valid;
  hf_int_rsp_t [NumSubch-1:0] sw_rsp;

  localparam int unsigned RecCountW = 32;

  logic [NumSubch-1:0] corr_rec_valid;
  hf_corr_rec_t [NumSubch-1:0] corr_rec;

  for (genvar s = 0; s < NumSubch; s++) begin : g_subch
    logic [RecCountW-1:0] corr_lines_q;
    logic [RecCountW-1:0] uncorr_lines_q;

    for (genvar h = 0; h < NumHosts; h++) begin : g_q
      assign subch_q_push[s][h] = q_push[h] && (q_subch[h] == HF_SUBCH_W'(s));
      assign host_q_ready[h][s] = subch_q_ready[s][h];
    end

    hf_subch #(
        .Cfg(Cfg)
    ) u_subch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rt_cfg_i      (rt_cfg),
        .rank_i        (rank_state[s]),
        .q_push_i      (subch_q_push[s]),
        .q_desc_i      (q_desc),
        .q_ready_o     (subch_q_ready[s]),
        .host_retire_i (host_retire),
        .host_drain_i  (host_drain),
        .wb_rd_req_o   (wb_rd_req[s]),
        .wb_rd_entry_o (wb_rd_entry[s]),
        .wb_rd_gnt_i   (wb_rd_gnt[s]),
        .wb_rd_valid_i (wb_rd_valid[s]),
        .wb_rd_src_i   (wb_rd_src[s]),
        .wb_rd_data_i  (wb_rd_data[s]),
        .wb_rd_mask_i  (wb_rd_mask[s]),
        .done_valid_o  (done_valid[s]),
        .done_entry_o  (done_entry[s]),
        .sw_req_o      (sw_req[s]),
        .sw_gnt_valid_i(sw_gnt_valid[s]),
        .sw_gnt_host_i (sw_gnt_host[s]),
        .sw_rsp_valid_o(sw_rsp_valid[s]),
        .sw_rsp_o      (sw_rsp[s]),
        .axi_aw_valid_o(axi_aw_valid_o[s]),
        .axi_aw_o      (axi_aw_o[s]),
        .axi_aw_ready_i(axi_aw_ready_i[s]),
        .axi_w_valid_o (axi_w_valid_o[s]),
        .axi_w_o       (axi_w_o[s]),
        .axi_w_ready_i (axi_w_ready_i[s]),
        .axi_b_valid_i (axi_b_valid_i[s]),
        .axi_b_i       (axi_b_i[s]),
        .axi_b_ready_o (axi_b_ready_o[s]),
        .axi_ar_valid_o(axi_ar_valid_o[s]),
        .axi_ar_o      (axi_ar_o[s]),
        .axi_ar_ready_i(axi_ar_ready_i[s]),
        .axi_r_valid_i (axi_r_valid_i[s]),
        .axi_r_i       (axi_r_i[s]),
        .axi_r_ready_o (axi_r_ready_o[s]),
        .rec_valid_o   (corr_rec_valid[s]),
        .rec_o         (corr_rec[s])
    );

    // Count line records until the error manager takes them
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        corr_lines_q   <= '0;
        uncorr_lines_q <= '0;
      end else if (corr_rec_valid[s]) begin
        if (corr_rec[s].uncorr) uncorr_lines_q <= uncorr_lines_q + RecCountW'(1);
        else corr_lines_q <= corr_lines_q + RecCountW'(1);
      end
    end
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

  // Register port until the register block is built
  assign apb_pready_o = apb_psel_i && apb_penable_i;
  assign apb_pslverr_o = apb_psel_i && apb_penable_i;
  assign apb_prdata_o = '0;

  // Interrupt port until the error manager is built
  assign msi_valid_o = 1'b0;
  assign msi_data_o = '0;

  // Inputs consumed by units not built yet
  logic unused_inputs;
  assign unused_inputs = ^{
    violation, host_rst_active, apb_pwrite_i, apb_paddr_i, apb_pwdata_i, msi_ready_i
  };

  // Record fields read by the error manager once it is built
  logic unused_records;
  always_comb begin
    unused_records = 1'b0;
    for (int unsigned s = 0; s < NumSubch; s++) begin
      unused_records ^= ^{corr_rec[s].kind, corr_rec[s].host, corr_rec[s].line,
                          corr_rec[s].axi_err, corr_rec[s].dev_count, corr_rec[s].failed_only};
    end
  end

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
