// Cover point binds

bind hf_pmc_top hf_cover_top #(
    .Cfg(Cfg)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rsp_valid_i(host_rsp_valid_o),
    .rsp_i      (host_rsp_o)
);

bind hf_host_port hf_cover_host_port u_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ingress_full_i       (ingress_full),
    .rsp_credit_none_i    (rsp_credit_q == '0),
    .rsp_waiting_i        (!local_empty),
    .timeout_i            (timeout_push),
    .req_seen_i           (req_seen),
    .req_no_credit_i      (req_no_credit),
    .req_bad_opcode_i     (req_bad_opcode),
    .req_bad_mask_i       (req_bad_mask),
    .req_tag_busy_i       (req_tag_busy),
    .rsp_credit_overflow_i(rsp_credit_overflow)
);

bind hf_host_tags hf_cover_host_tags u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .tags_full_i(&tag_busy_q)
);

bind hf_firewall hf_cover_firewall #(
    .Cfg   (Cfg),
    .CountW(WaitCntW)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .take_want_i  (s2_valid_q && !s2_stale && !s2_q.dec_err && s2_allowed && s2_q_ready),
    .offer_valid_i(trk_offer_valid_i),
    .take_ok_i    (take_ok_q),
    .waiting_i    (waiting_q)
);

bind hf_host_contain hf_cover_contain #(
    .CountW(WaitCntW)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enter_i     (enter),
    .leave_i     (leave),
    .retired_i   (retired),
    .drain_mode_i(port_rst_drain_i),
    .fatal_q_i   (fatal_q),
    .fatal_d_i   (fatal_d),
    .active_q_i  (active_q),
    .drain_q_i   (drain_q),
    .done_q_i    (done_q),
    .request_i   (request),
    .waiting_i   (waiting_q)
);

bind hf_tracker hf_cover_tracker #(
    .Cfg   (Cfg),
    .CountW(CountW)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .used_i       (used_q),
    .shared_open_i(shared_open),
    .offer_valid_i(offer_valid_q)
);

bind hf_trk_snap hf_cover_snap #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .snap_start_i(snap_start_i),
    .member_i    (member),
    .snap_i      (snap_q),
    .done_valid_i(done_valid_i),
    .done_entry_i(done_entry_i)
);

bind hf_ext_mgr hf_cover_ext_mgr u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .idle_i         (state_q == MGR_IDLE),
    .check_i        (state_q == MGR_CHECK),
    .apply_i        (state_q == MGR_APPLY),
    .snap_i         (state_q == MGR_SNAP),
    .drain_i        (state_q == MGR_DRAIN),
    .check_ok_i     (check_ok),
    .release_i      (cmd_q.op == HF_EXT_RELEASE),
    .add_i          (cmd_q.op == HF_EXT_ADD),
    .share_i        (cmd_q.op == HF_EXT_SHARE),
    .drain_free_i   (drain_free),
    .drain_timeout_i(drain_timeout),
    .accept_i       (accept),
    .refuse_i       (refuse)
);

bind hf_pool_map hf_cover_pool_map u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .load_i     (state_q == MAP_LOAD),
    .load_done_i(state_d == MAP_READY)
);

bind hf_sparing hf_cover_sparing u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (active_q),
    .load_new_i   (load_new),
    .load_retry_i (load_retry),
    .done_valid_i (done_valid),
    .done_err_i   (done.err),
    .advance_i    (advance),
    .window_full_i(32'(occ_q) == InFlight),
    .load_skip_i  (load_skip),
    .stop_i       (give_up),
    .stop_okay_i  (stop_q && done_okay),
    .stop_done_i  (stop_done)
);

bind hf_corrector hf_cover_corrector u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in_valid_i       (in_valid_i),
    .in_ready_i       (in_ready_o),
    .in_mode_i        (in_layout_i.mode),
    .out_valid_i      (out_valid_o),
    .out_ready_i      (out_ready_i),
    .out_uncorr_i     (out_uncorr_o),
    .out_failed_only_i(out_failed_only_o)
);

bind hf_rmw hf_cover_rmw u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (in_valid_i && in_ready_o),
    .kind_i (in_i.meta.kind),
    .state_i(in_i.state)
);

bind hf_err_evq hf_cover_evq u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .overflow_i  (overflow_o),
    .store_full_i(store_full),
    .msi_valid_i (msi_valid_o),
    .msi_ready_i (msi_ready_i)
);

bind hf_err_poison hf_cover_fifo u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full_i(full_o)
);

bind hf_fifo hf_cover_fifo u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full_i(full_o)
);

bind hf_ingress_fifo hf_cover_fifo u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full_i(full_o)
);
