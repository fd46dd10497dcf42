`verilator_config
// The shared package serves every unit, so most of it is unused in one test
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hf_pkg.sv"
// Testbench arithmetic mixes widths on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/host/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/host/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/host/*"
// Testbench monitors use blocking assignments in clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/host/*"
