# Generic cell count of a unit by kind
yosys -import

# Arguments: top module, output file, file list
set top [lindex $argv 0]
set out_file [lindex $argv 1]
set file_list [lindex $argv 2]

set fp [open $file_list r]
set files [split [string trim [read $fp]] "\n"]
close $fp

# Keep the RAM macros as black boxes
set blackbox_args {}
foreach file $files {
  if {[string match "*/macros/*" $file]} {
    lappend blackbox_args --blackboxed-module [file rootname [file tail $file]]
  }
}

# Elaborate and flatten without mapping, so each cell keeps its word width
read_slang -DSYNTHESIS --ignore-assertions --top $top {*}$blackbox_args {*}$files
hierarchy -check -top $top
yosys proc
flatten
opt -fast
wreduce
opt_clean -purge
tee -q -o $out_file stat -width
