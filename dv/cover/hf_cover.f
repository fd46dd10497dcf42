dv/cover/hf_cover_contain.sv
dv/cover/hf_cover_corrector.sv
dv/cover/hf_cover_evq.sv
dv/cover/hf_cover_ext_mgr.sv
dv/cover/hf_cover_firewall.sv
dv/cover/hf_cover_fifo.sv
dv/cover/hf_cover_host_port.sv
dv/cover/hf_cover_host_tags.sv
dv/cover/hf_cover_pool_map.sv
dv/cover/hf_cover_rmw.sv
dv/cover/hf_cover_sched.sv
dv/cover/hf_cover_sched_ctx.sv
dv/cover/hf_cover_snap.sv
dv/cover/hf_cover_sparing.sv
dv/cover/hf_cover_top.sv
dv/cover/hf_cover_tracker.sv
dv/cover/hf_cover_bind.sv
dv/cover/hf_cover_bind_sched.sv
