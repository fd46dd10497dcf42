# Setup check after fanout buffering, in OpenROAD
set top $::env(STA_TOP)
set out_dir $::env(STA_DIR)
set lib_dir $::env(STA_LIB_DIR)
set period 2353
set io_delay [expr {0.2 * $period}]
set platform $::env(FLOW_HOME)/platforms/asap7

# Read views of cells and macros, then the netlist
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef]] {
  read_lef $lef
}
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*.lib]] {
  read_liberty $lib
}
foreach lib [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $top

create_clock -name clk -period $period [get_ports clk_i]
set data_inputs [lsearch -all -inline -not [all_inputs] [get_ports clk_i]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_load 3.898 [all_outputs]
set_false_path -from [get_ports rst_ni]

# Buffer high fanout nets by gain as placement would, without wire load.
# The option is marked deprecated, but without it such nets stay unbuffered.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -buffer_gain 4.0

report_checks -path_delay max -format full -fields {fanout} -digits 1 > $out_dir/sta_buffered_path.txt
set path_end [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
set summary [open $out_dir/sta_buffered.txt w]
puts $summary "slack [format %.1f [get_property $path_end slack]]"
puts $summary "start [get_full_name [get_property $path_end startpoint]]"
puts $summary "end [get_full_name [get_property $path_end endpoint]]"
close $summary
puts "sta: $top buffered done"
exit
