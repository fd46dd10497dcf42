# Extent release holder loop bound

# Keep the table RAM macros as black boxes, so their ports must match exactly.

[gold]
read_slang -DSYNTHESIS --top hf_ext_mgr --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_ram_1p.sv gold/rtl/prim/macros/fakeram7_256x256.sv gold/rtl/prim/macros/fakeram7_64x256.sv gold/rtl/prim/macros/fakeram7_256x32.sv gold/rtl/prim/macros/fakeram7_128x64.sv gold/rtl/prim/macros/fakeram7_2048x39.sv gold/rtl/core/hf_ext_mgr.sv
prep -top hf_ext_mgr

[gate]
read_slang -DSYNTHESIS --top hf_ext_mgr --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_ram_1p.sv gate/rtl/prim/macros/fakeram7_256x256.sv gate/rtl/prim/macros/fakeram7_64x256.sv gate/rtl/prim/macros/fakeram7_256x32.sv gate/rtl/prim/macros/fakeram7_128x64.sv gate/rtl/prim/macros/fakeram7_2048x39.sv gate/rtl/core/hf_ext_mgr.sv
prep -top hf_ext_mgr

[strategy sat]
use sat
depth 5

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
