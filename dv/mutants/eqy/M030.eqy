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
