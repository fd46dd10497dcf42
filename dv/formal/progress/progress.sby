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
read_slang -DSYNTHESIS --top hf_fv_progress hf_pkg.sv hf_ffs.sv hf_wrr_arb.sv hf_sched_arb.sv hf_fv_progress.sv
prep -top hf_fv_progress

[files]
rtl/pkg/hf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/prim/hf_wrr_arb.sv
rtl/subch/hf_sched_arb.sv
dv/formal/progress/hf_fv_progress.sv
