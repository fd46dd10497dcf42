# Scheduler arbitration candidate loop bound

[gold]
read_slang -DSYNTHESIS --top hf_sched_arb gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_ffs.sv gold/rtl/prim/hf_wrr_arb.sv gold/rtl/subch/hf_sched_arb.sv
prep -top hf_sched_arb

[gate]
read_slang -DSYNTHESIS --top hf_sched_arb gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_ffs.sv gate/rtl/prim/hf_wrr_arb.sv gate/rtl/subch/hf_sched_arb.sv
prep -top hf_sched_arb

[strategy sat]
use sat
depth 5

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
