`verilator_config
// The shared package declares constants and helpers that this unit does not use
lint_off -rule UNUSEDPARAM -file "*hf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*hf_pkg.sv"
// Testbench helpers take whole int arguments and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sched/*"
// The environment drives inputs at the falling edge with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/sched/*"
