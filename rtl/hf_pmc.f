rtl/pkg/hf_pkg.sv
rtl/prim/hf_gf_pkg.sv
rtl/subch/hf_ecc_tables_pkg.sv
rtl/subch/hf_corr_pkg.sv
rtl/core/hf_regs_pkg.sv
rtl/subch/hf_rdbuf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/prim/hf_fifo.sv
rtl/prim/hf_rr_arb.sv
rtl/prim/hf_wrr_arb.sv
rtl/prim/hf_ram_1p.sv
rtl/prim/hf_ram_1r1w.sv
rtl/prim/macros/fakeram7_256x256.sv
rtl/prim/macros/fakeram7_64x256.sv
rtl/prim/macros/fakeram7_256x32.sv
rtl/prim/macros/fakeram7_128x64.sv
rtl/prim/macros/fakeram7_2048x39.sv
rtl/prim/macros/fakeregfile_128x64.sv
rtl/prim/macros/fakeregfile_64x64.sv
rtl/host/hf_ingress_fifo.sv
rtl/host/hf_host_contain.sv
rtl/host/hf_host_tags.sv
rtl/host/hf_host_port.sv
rtl/host/hf_addr_decode.sv
rtl/host/hf_firewall.sv
rtl/host/hf_host.sv
rtl/core/hf_ext_mgr.sv
rtl/core/hf_pool_map.sv
rtl/core/hf_trk_wbuf.sv
rtl/core/hf_trk_snap.sv
rtl/core/hf_tracker.sv
rtl/core/hf_rsp_switch.sv
rtl/core/hf_err_poison.sv
rtl/core/hf_err_count.sv
rtl/core/hf_err_evq.sv
rtl/core/hf_err_mgr.sv
rtl/core/hf_scrubber.sv
rtl/core/hf_sparing.sv
rtl/core/hf_bg_arb.sv
rtl/core/hf_regs_cfg.sv
rtl/core/hf_regs.sv
rtl/subch/hf_ecc_enc.sv
rtl/subch/hf_ecc_check.sv
rtl/subch/hf_sched_queues.sv
rtl/subch/hf_sched_arb.sv
rtl/subch/hf_sched_check.sv
rtl/subch/hf_sched_ctx.sv
rtl/subch/hf_sched_issue.sv
rtl/subch/hf_sched.sv
rtl/subch/hf_corr_syn.sv
rtl/subch/hf_corr_bm.sv
rtl/subch/hf_corr_omega.sv
rtl/subch/hf_corr_chien.sv
rtl/subch/hf_corrector.sv
rtl/subch/hf_rdbuf_slots.sv
rtl/subch/hf_rdbuf_wrec.sv
rtl/subch/hf_rdbuf_release.sv
rtl/subch/hf_rdbuf.sv
rtl/subch/hf_rmw.sv
rtl/subch/hf_subch.sv
rtl/top/hf_pmc_top.sv
