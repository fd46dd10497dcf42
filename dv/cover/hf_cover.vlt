`verilator_config
// Count the design only, so the testbench and its models stay uninstrumented
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
