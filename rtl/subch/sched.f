rtl/subch/hf_sched_queues.sv
rtl/subch/hf_sched_arb.sv
rtl/subch/hf_sched_check.sv
rtl/subch/hf_sched_ctx.sv
rtl/subch/hf_sched_issue.sv
rtl/subch/hf_sched.sv
