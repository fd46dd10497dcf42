[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top hf_fv_reset hf_pkg.sv hf_ffs.sv hf_fifo.sv hf_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv hf_ingress_fifo.sv hf_host_contain.sv hf_host_tags.sv hf_host_port.sv hf_fv_reset.sv
prep -top hf_fv_reset

[files]
rtl/pkg/hf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/prim/hf_fifo.sv
rtl/prim/hf_ram_1r1w.sv
rtl/prim/macros/fakeregfile_128x64.sv
rtl/prim/macros/fakeregfile_64x64.sv
rtl/host/hf_ingress_fifo.sv
rtl/host/hf_host_contain.sv
rtl/host/hf_host_tags.sv
rtl/host/hf_host_port.sv
dv/formal/reset/hf_fv_reset.sv
