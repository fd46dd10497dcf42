[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -G Reverts=1 --top hf_fv_order hf_pkg.sv hf_ffs.sv hf_sched_check.sv hf_sched_ctx.sv hf_fv_order.sv
prep -top hf_fv_order

[files]
rtl/pkg/hf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/subch/hf_sched_check.sv
rtl/subch/hf_sched_ctx.sv
dv/formal/order/hf_fv_order.sv
