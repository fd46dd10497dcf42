# Merge byte loop bound

[gold]
read_slang -DSYNTHESIS --top hf_rmw gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_fifo.sv gold/rtl/subch/hf_rmw.sv
prep -top hf_rmw

[gate]
read_slang -DSYNTHESIS --top hf_rmw gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_fifo.sv gate/rtl/subch/hf_rmw.sv
prep -top hf_rmw

[strategy sat]
use sat
depth 5

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
