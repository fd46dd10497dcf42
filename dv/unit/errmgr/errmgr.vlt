`verilator_config
// The shared package declares constants and helpers that this unit does not use
lint_off -rule UNUSEDPARAM -file "*hf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*hf_pkg.sv"
// The testbench drives inputs at the falling edge with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/errmgr/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/errmgr/*"
// The model class sits in its package file
lint_off -rule DECLFILENAME -file "*dv/unit/errmgr/*"
