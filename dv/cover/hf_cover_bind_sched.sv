// Scheduler cover point binds

bind hf_sched_check hf_cover_sched #(
    .Hosts(Cfg.NumHosts)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .scrub_cmd_i     (bg_cmd && b_kind_i == HF_KIND_SCRUB),
    .spare_cmd_i     (bg_cmd && b_kind_i == HF_KIND_SPARE),
    .host_write_i    (host_cmd && write_class),
    .park_i          (park),
    .host_conflict_i (conflict),
    .bg_pending_hit_i(pend_hit[BgPend]),
    .scrub_yield_i   (bg_yield),
    .pend_i          (host_pend_q & ~drop_i),
    .pend_rd_i       (host_pend_rd_q),
    .rd_cap_ok_i     (rd_cap_ok_i),
    .wr_cap_ok_i     (wr_cap_ok_i)
);

bind hf_sched_ctx hf_cover_sched_ctx #(
    .Cfg   (Cfg),
    .RdCntW(RdCntW),
    .WrCntW(WrCntW)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_cap_ok_i  (rd_cap_ok_q),
    .wr_cap_ok_i  (wr_cap_ok_q),
    .rd_share_ok_i(rd_share_ok_q),
    .wr_share_ok_i(wr_share_ok_q),
    .host_open_i  (host_open_q),
    .alloc_rd_i   (alloc_host_rd),
    .alloc_wr_i   (alloc_host_wr),
    .alloc_host_i (alloc_host_i),
    .rd_count_i   (rd_count_q),
    .wr_count_i   (wr_count_q),
    .wr_owed_i    (wr_owed_q)
);
