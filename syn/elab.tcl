# Elaboration check of the whole design
yosys -import

set build [lindex $argv 0]
set defines {-DSYNTHESIS}
if {$build eq "minimal"} {
  lappend defines -DHF_BUILD_MINIMAL
}

set fp [open rtl/hf_pmc.f r]
set files [split [string trim [read $fp]] "\n"]
close $fp

# Read and elaborate
read_slang {*}$defines --top hf_pmc_top {*}$files
hierarchy -check -top hf_pmc_top
proc
opt_clean

# Reject latches and structural faults
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
log "elab: $build build clean"
