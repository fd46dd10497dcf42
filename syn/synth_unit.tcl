# Unit synthesis to ASAP7 cells
yosys -import

# Arguments: top module, output folder, liberty folder, flat or hier, file
# list, then extra sources
set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set lib_dir [lindex $argv 2]
set mode [lindex $argv 3]
set file_list [lindex $argv 4]
set extra_files [lrange $argv 5 end]
set period 2353
set platform $::env(FLOW_HOME)/platforms/asap7

set fp [open $file_list r]
set files [split [string trim [read $fp]] "\n"]
close $fp

# Collect the WC cell libraries and the macro libraries
set cell_libs [lsort [glob $lib_dir/asap7sc7p5t_*.lib]]
set seq_lib [glob $lib_dir/asap7sc7p5t_SEQ_*.lib]
set macro_libs [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]]
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}

# Read macros as black boxes from their Liberty views
set macro_names {}
foreach lib $macro_libs {
  lappend macro_names [file rootname [file tail $lib]]
}
read_liberty -lib {*}$macro_libs
set blackbox_args {}
foreach name $macro_names {
  lappend blackbox_args --blackboxed-module $name
}

# Elaborate the unit with assertions left out
set slang_args [list -DSYNTHESIS --ignore-assertions --top $top]
set synth_args [list -top $top -noabc]
if {$mode eq "hier"} {
  lappend slang_args --keep-hierarchy
} else {
  lappend synth_args -flatten
}
read_slang {*}$slang_args {*}$blackbox_args {*}$files {*}$extra_files
hierarchy -check -top $top

# Map generic logic, adders as Kogge-Stone trees
lappend synth_args -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
synth {*}$synth_args -run :fine

# List inferred memories over 4,096 bits, which the layout flow refuses
set memories [open $out_dir/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  set split_at [string first "/" $path]
  set module [string range $path 0 [expr {$split_at - 1}]]
  set cell [string range $path [expr {$split_at + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  if {$width * $size > 4096} {
    puts $memories "$module $cell ${size}x${width}"
  }
}
close $memories

synth {*}$synth_args -run fine:
chformal -remove
delete t:\$print
opt -purge

# Name flops after their registers so timing reports read as RTL
yosys rename -wire

# Map flops and logic to the WC libraries
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero
abc -D $period {*}$lib_args {*}$dont_use
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Report and write the netlist for timing
tee -o $out_dir/stat.json stat -json -top $top {*}$lib_args
tee -o $out_dir/stat.txt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
log "synth: $top done"
