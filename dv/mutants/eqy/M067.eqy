# Background reserve flag reset value

# Prove in hf_sched, because the context tables alone are not equivalent.
# The flag leaves hf_sched_ctx as bg_ok_o, which differs in the first cycle
# after reset. Its readers in the arbiter and the check stage are guarded by
# the background slot and the check-stage background flag, both reset to 0,
# and the flag is loaded from the reserve counts at the next edge.
# Prove at two hosts with two read and two write contexts, one of each kept
# for background sequences. The queues, the issue stage and the weighted
# arbiter are black boxes, so their ports must match exactly.
# Start the two guard flops at their reset value of 0. The flag itself and
# every other flop start free, and the reset input stays free in every cycle.
# Leave the flag, its two guards and the terms between them and a matched
# net unmatched, so that each reader of the flag shares a partition with its
# guard. No opt pass runs, so no term is merged with a matched one.

[gold]
read_slang -DSYNTHESIS --top hf_sched -G Cfg='{NumHosts:2,NumSubch:1,IngressDepth:4,RspCreditMax:4,ErrRspDepth:2,TrkEntries:16,TrkBanks:2,TrkReserved:1,TrkHostMax:8,HostQDepth:3,RdCtx:2,WrCtx:2,RdCtxHostCap:1,WrCtxHostCap:1,RdCtxRsv:1,WrCtxRsv:1,PendingDepth:1,CplDepth:4,TimeoutPrescale:16,TimeoutTicks:15,EventDepth:4,PoisonDepth:4,SpareInFlight:1,ScrubEn:1,SparingEn:1,ExtentMgrEn:0,KeyIds:64,EncryptEn:0} --blackboxed-module hf_sched_queues --blackboxed-module hf_sched_issue --blackboxed-module hf_wrr_arb --blackboxed-module hf_fifo --blackboxed-module hf_ecc_enc gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_ffs.sv gold/rtl/prim/hf_fifo.sv gold/rtl/subch/hf_ecc_tables_pkg.sv gold/rtl/subch/hf_ecc_enc.sv gold/rtl/prim/hf_wrr_arb.sv gold/rtl/subch/hf_sched_queues.sv gold/rtl/subch/hf_sched_arb.sv gold/rtl/subch/hf_sched_check.sv gold/rtl/subch/hf_sched_ctx.sv gold/rtl/subch/hf_sched_issue.sv gold/rtl/subch/hf_sched.sv
hierarchy -top hf_sched
proc
flatten
opt_clean
setattr -set init 1'b0 w:u_arb.bg_valid_q
setattr -set init 1'b0 w:u_arb.b_bg_q

[gate]
read_slang -DSYNTHESIS --top hf_sched -G Cfg='{NumHosts:2,NumSubch:1,IngressDepth:4,RspCreditMax:4,ErrRspDepth:2,TrkEntries:16,TrkBanks:2,TrkReserved:1,TrkHostMax:8,HostQDepth:3,RdCtx:2,WrCtx:2,RdCtxHostCap:1,WrCtxHostCap:1,RdCtxRsv:1,WrCtxRsv:1,PendingDepth:1,CplDepth:4,TimeoutPrescale:16,TimeoutTicks:15,EventDepth:4,PoisonDepth:4,SpareInFlight:1,ScrubEn:1,SparingEn:1,ExtentMgrEn:0,KeyIds:64,EncryptEn:0} --blackboxed-module hf_sched_queues --blackboxed-module hf_sched_issue --blackboxed-module hf_wrr_arb --blackboxed-module hf_fifo --blackboxed-module hf_ecc_enc gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_ffs.sv gate/rtl/prim/hf_fifo.sv gate/rtl/subch/hf_ecc_tables_pkg.sv gate/rtl/subch/hf_ecc_enc.sv gate/rtl/prim/hf_wrr_arb.sv gate/rtl/subch/hf_sched_queues.sv gate/rtl/subch/hf_sched_arb.sv gate/rtl/subch/hf_sched_check.sv gate/rtl/subch/hf_sched_ctx.sv gate/rtl/subch/hf_sched_issue.sv gate/rtl/subch/hf_sched.sv
hierarchy -top hf_sched
proc
flatten
opt_clean
setattr -set init 1'b0 w:u_arb.bg_valid_q
setattr -set init 1'b0 w:u_arb.b_bg_q

[match hf_sched]
gold-nomatch bg_ok
gold-nomatch *.bg_ok_q
gold-nomatch *.bg_ok_o
gold-nomatch *.bg_ok_i
gold-nomatch u_arb.bg_valid_q
gold-nomatch u_arb.bg_wait_o
gold-nomatch bg_wait
gold-nomatch u_arb.bg_eligible
gold-nomatch u_arb.b_bg_q
gold-nomatch u_arb.b_bg_o
gold-nomatch b_bg
gold-nomatch u_check.b_bg_i
gold-nomatch u_check.bg_cmd
gold-nomatch u_check.res_ok

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

# Prove every net as a whole instead of bit by bit. Bit by bit gave 9,592
# partitions, a partition step of several minutes and one solver process
# for each partition, and the proof did not finish within 50 minutes.
[collect *]
join *
