rtl/core/hf_trk_wbuf.sv
rtl/core/hf_trk_snap.sv
rtl/core/hf_tracker.sv
