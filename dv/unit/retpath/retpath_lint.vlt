`verilator_config
// Shared package constants and helper arguments are used by other units
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hf_pkg.sv"
