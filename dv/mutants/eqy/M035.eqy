# Overflow group loop bound
# The event FIFO is mapped to flops, because the sat strategy skips memories

[gold]
read_slang -DSYNTHESIS --top hf_err_evq gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_fifo.sv gold/rtl/core/hf_err_evq.sv
prep -top hf_err_evq
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --top hf_err_evq gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_fifo.sv gate/rtl/core/hf_err_evq.sv
prep -top hf_err_evq
memory_map
opt_clean

[strategy sat]
use sat
depth 5

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
