[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top hf_fv_ownership hf_pkg.sv hf_fv_ram_1p.sv hf_ext_mgr.sv hf_fv_ownership.sv
prep -top hf_fv_ownership
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/hf_pkg.sv
dv/formal/ownership/hf_fv_ram_1p.sv
rtl/core/hf_ext_mgr.sv
dv/formal/ownership/hf_fv_ownership.sv
