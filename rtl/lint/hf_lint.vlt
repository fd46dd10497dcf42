`verilator_config

// Package constants serve every unit, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/crypto/hf_aes_pkg.sv"

// Package functions take the whole configuration struct and use a few fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hf_pkg.sv"


// Latency assertions of the XTS units look back one pipeline length, which costs only simulation flops
lint_off -rule TICKCOUNT -file "*rtl/subch/hf_xts_*.sv"
