# Elaboration check of the whole design, or of the units not yet in it

set build [lindex $argv 0]
set defines {-DSYNTHESIS}
set tops {{hf_pmc_top rtl/hf_pmc.f}}
set extra_files {}
if {$build eq "minimal"} {
  lappend defines -DHF_BUILD_MINIMAL
}
if {$build eq "pnr"} {
  set tops {{hf_pmc_pnr_top rtl/hf_pmc.f}}
  lappend extra_files syn/pnr/hf_pnr_pkg.sv syn/pnr/hf_pmc_pnr_top.sv
}
if {$build eq "crypto"} {
  set tops {
    {hf_aes_enc rtl/crypto/crypto.f}
    {hf_aes_dec rtl/crypto/crypto.f}
    {hf_key_store rtl/crypto/keys.f}
    {hf_key_mgr rtl/crypto/keys.f}
    {hf_xts_tweak rtl/crypto/crypto.f}
    {hf_xts_enc rtl/crypto/crypto.f}
  }
}
if {$build eq "xts_dec"} {
  set tops {{hf_xts_dec rtl/crypto/xts_dec.f}}
}

foreach entry $tops {
  lassign $entry top file_list
  set fp [open $file_list r]
  set files [split [string trim [read $fp]] "\n"]
  close $fp

  # Read and elaborate
  yosys design -reset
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
}
yosys log "elab: $build build clean"
