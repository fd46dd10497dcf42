[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top hf_fv_layout hf_pkg.sv hf_ffs.sv hf_sparing.sv hf_fv_layout.sv
prep -top hf_fv_layout

[files]
rtl/pkg/hf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/core/hf_sparing.sv
dv/formal/layout/hf_fv_layout.sv
