# Elaboration check of the whole design

set build [lindex $argv 0]
set defines {-DSYNTHESIS}
set top hf_pmc_top
set extra_files {}
if {$build eq "minimal"} {
  lappend defines -DHF_BUILD_MINIMAL
}
if {$build eq "pnr"} {
  set top hf_pmc_pnr_top
  lappend extra_files syn/pnr/hf_pnr_pkg.sv syn/pnr/hf_pmc_pnr_top.sv
}

set fp [open rtl/hf_pmc.f r]
set files [split [string trim [read $fp]] "\n"]
close $fp

# Read and elaborate
yosys read_slang {*}$defines --top $top {*}$files {*}$extra_files
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Flatten so that loops through several units are seen too
yosys flatten
yosys opt_clean

# Reject latches and structural faults
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys log "elab: $build build clean"
