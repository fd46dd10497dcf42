[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top hf_fv_keys hf_pkg.sv hf_aes_pkg.sv hf_fv_ram_1r1w.sv hf_key_store.sv hf_key_mgr.sv hf_fv_keys.sv
prep -top hf_fv_keys
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/hf_pkg.sv
rtl/crypto/hf_aes_pkg.sv
dv/formal/keys/hf_fv_ram_1r1w.sv
rtl/subch/hf_key_store.sv
rtl/core/hf_key_mgr.sv
dv/formal/keys/hf_fv_keys.sv
