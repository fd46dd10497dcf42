# Tracker bank to host index default

# Prove at two hosts, two banks, 16 entries and one subchannel. The eqy
# partition step grows with the square of the write buffer's data bits, and
# the shipped sizes did not partition within 15 minutes.
# Keep the RAM macros as black boxes, so their ports must match exactly.
# Leave the bank index and the write address unmatched, because both differ
# by design in a cycle where the bank is not written. Leave the bank's host
# map, take and write enable unmatched as well, so that every cone that reads
# the index also sees why the index is unused.

[gold]
read_slang -DSYNTHESIS --top hf_tracker -G Cfg='{NumHosts:2,NumSubch:1,IngressDepth:16,RspCreditMax:32,ErrRspDepth:4,TrkEntries:16,TrkBanks:2,TrkReserved:1,TrkHostMax:8,HostQDepth:8,RdCtx:128,WrCtx:64,RdCtxHostCap:32,WrCtxHostCap:16,RdCtxRsv:8,WrCtxRsv:8,PendingDepth:4,CplDepth:16,TimeoutPrescale:256,TimeoutTicks:255,ScrubEn:1,SparingEn:1,ExtentMgrEn:1,EventDepth:64,PoisonDepth:256,SpareInFlight:8,KeyIds:64,EncryptEn:0} --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_ffs.sv gold/rtl/prim/hf_rr_arb.sv gold/rtl/prim/hf_ram_1r1w.sv gold/rtl/prim/macros/fakeregfile_128x64.sv gold/rtl/prim/macros/fakeregfile_64x64.sv gold/rtl/core/hf_trk_wbuf.sv gold/rtl/core/hf_trk_snap.sv gold/rtl/core/hf_tracker.sv
prep -top hf_tracker

[gate]
read_slang -DSYNTHESIS --top hf_tracker -G Cfg='{NumHosts:2,NumSubch:1,IngressDepth:16,RspCreditMax:32,ErrRspDepth:4,TrkEntries:16,TrkBanks:2,TrkReserved:1,TrkHostMax:8,HostQDepth:8,RdCtx:128,WrCtx:64,RdCtxHostCap:32,WrCtxHostCap:16,RdCtxRsv:8,WrCtxRsv:8,PendingDepth:4,CplDepth:16,TimeoutPrescale:256,TimeoutTicks:255,ScrubEn:1,SparingEn:1,ExtentMgrEn:1,EventDepth:64,PoisonDepth:256,SpareInFlight:8,KeyIds:64,EncryptEn:0} --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_ffs.sv gate/rtl/prim/hf_rr_arb.sv gate/rtl/prim/hf_ram_1r1w.sv gate/rtl/prim/macros/fakeregfile_128x64.sv gate/rtl/prim/macros/fakeregfile_64x64.sv gate/rtl/core/hf_trk_wbuf.sv gate/rtl/core/hf_trk_snap.sv gate/rtl/core/hf_tracker.sv
prep -top hf_tracker

[match hf_tracker]
gold-nomatch bank_host_idx
gold-nomatch wr_index
gold-nomatch u_wbuf.wr_index_i
gold-nomatch *.waddr_i
gold-nomatch bank_host
gold-nomatch bank_take
gold-nomatch taken
gold-nomatch u_snap.entry_new_i
gold-nomatch wr_valid
gold-nomatch u_wbuf.wr_valid_i
gold-nomatch *.we_i

[strategy sat]
use sat
depth 5

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
