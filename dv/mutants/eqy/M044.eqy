# Pending-list index reset value

# Prove at two hosts and eight read and write contexts. The shipped sizes
# give about 32,000 partitions, which take far longer than the other proofs.
# Start the pending flags at their reset value of zero. Every other flop is
# left free, and the reset input stays free in every cycle.
# Leave the flags, the index and the insert and remove terms unmatched, so
# that the index sits in one partition with the flag that guards its reads.
# The sat strategy proves the combinational partitions, and PDR proves the
# sequential one, where the index differs only while its flag is clear.

[gold]
read_slang -DSYNTHESIS --top hf_sched_check -G Cfg='{NumHosts:2,NumSubch:1,IngressDepth:16,RspCreditMax:32,ErrRspDepth:4,TrkEntries:16,TrkBanks:2,TrkReserved:1,TrkHostMax:8,HostQDepth:8,RdCtx:8,WrCtx:8,RdCtxHostCap:4,WrCtxHostCap:4,RdCtxRsv:2,WrCtxRsv:2,PendingDepth:4,CplDepth:16,TimeoutPrescale:256,TimeoutTicks:255,EventDepth:64,PoisonDepth:256,SpareInFlight:8,ScrubEn:1,SparingEn:1,ExtentMgrEn:1,KeyIds:64,EncryptEn:0} gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_ffs.sv gold/rtl/subch/hf_sched_check.sv
prep -top hf_sched_check
setattr -set init 2'b00 w:host_pend_q

[gate]
read_slang -DSYNTHESIS --top hf_sched_check -G Cfg='{NumHosts:2,NumSubch:1,IngressDepth:16,RspCreditMax:32,ErrRspDepth:4,TrkEntries:16,TrkBanks:2,TrkReserved:1,TrkHostMax:8,HostQDepth:8,RdCtx:8,WrCtx:8,RdCtxHostCap:4,WrCtxHostCap:4,RdCtxRsv:2,WrCtxRsv:2,PendingDepth:4,CplDepth:16,TimeoutPrescale:256,TimeoutTicks:255,EventDepth:64,PoisonDepth:256,SpareInFlight:8,ScrubEn:1,SparingEn:1,ExtentMgrEn:1,KeyIds:64,EncryptEn:0} gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_ffs.sv gate/rtl/subch/hf_sched_check.sv
prep -top hf_sched_check
setattr -set init 2'b00 w:host_pend_q

[match hf_sched_check]
gold-nomatch host_pend_q
gold-nomatch host_pend_d
gold-nomatch host_pend_idx_q
gold-nomatch host_pend_idx_d
gold-nomatch pend_insert
gold-nomatch pend_remove

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
