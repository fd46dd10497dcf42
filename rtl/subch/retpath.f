rtl/subch/hf_corr_pkg.sv
rtl/subch/hf_rdbuf_pkg.sv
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
rtl/core/hf_rsp_switch.sv
