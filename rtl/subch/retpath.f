rtl/subch/hf_rdbuf.sv
rtl/subch/hf_rmw.sv
rtl/core/hf_rsp_switch.sv
