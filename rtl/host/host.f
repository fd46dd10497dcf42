rtl/core/hf_ext_mgr.sv
rtl/core/hf_pool_map.sv
rtl/host/hf_addr_decode.sv
rtl/host/hf_firewall.sv
rtl/host/hf_ingress_fifo.sv
rtl/host/hf_host_contain.sv
rtl/host/hf_host_tags.sv
rtl/host/hf_host_port.sv
