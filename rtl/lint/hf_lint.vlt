`verilator_config

// Package constants serve every unit, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hf_pkg.sv"
