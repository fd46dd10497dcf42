# Host port tag table split at the layout size

# Prove hf_host_port at the layout configuration against the port as it was
# before the tag table moved into hf_host_tags. make eqv-host-tags places the
# earlier tree as gold and this tree as gate.
# Flatten both sides. The table's flops then carry the u_tags prefix in the
# gate only, so every gold net is matched to the gate net of the same name or,
# where there is none, to that name under u_tags. The same-name rule is final
# because eqy refuses a gold net with two gate matches.
# Keep the RAM macros as black boxes, so their ports must match exactly.

# Leave out eqy's buffers on named nets. With them, a gate net that the split
# only renames (the error tag that u_tags reads from the local queue's input)
# ends a buffer chain, and eqy then finds two gate matches for one gold bit.
[options]
insbuf off

[gold]
read_slang -DSYNTHESIS --top hf_host_port -G Cfg=hf_pnr_pkg::HF_PNR_CFG --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 gold/rtl/pkg/hf_pkg.sv gold/syn/pnr/hf_pnr_pkg.sv gold/rtl/prim/hf_ffs.sv gold/rtl/prim/hf_fifo.sv gold/rtl/prim/hf_ram_1r1w.sv gold/rtl/prim/macros/fakeregfile_128x64.sv gold/rtl/prim/macros/fakeregfile_64x64.sv gold/rtl/host/hf_ingress_fifo.sv gold/rtl/host/hf_host_contain.sv gold/rtl/host/hf_host_port.sv
prep -flatten -top hf_host_port

[gate]
read_slang -DSYNTHESIS --top hf_host_port -G Cfg=hf_pnr_pkg::HF_PNR_CFG --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 gate/rtl/pkg/hf_pkg.sv gate/syn/pnr/hf_pnr_pkg.sv gate/rtl/prim/hf_ffs.sv gate/rtl/prim/hf_fifo.sv gate/rtl/prim/hf_ram_1r1w.sv gate/rtl/prim/macros/fakeregfile_128x64.sv gate/rtl/prim/macros/fakeregfile_64x64.sv gate/rtl/host/hf_ingress_fifo.sv gate/rtl/host/hf_host_contain.sv gate/rtl/host/hf_host_tags.sv gate/rtl/host/hf_host_port.sv
prep -flatten -top hf_host_port

[match hf_host_port]
final-gold-match *
gold-match * u_tags.\1

[strategy sat]
use sat
depth 5

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the table's nets cost
# thousands of them.
[collect *]
join *
