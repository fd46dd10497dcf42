# Setup check of one unit netlist at the WC corner
# sta takes no script arguments, so the unit comes in the environment
set top $::env(STA_TOP)
set out_dir $::env(STA_DIR)
set lib_dir $::env(STA_LIB_DIR)
set period 2353
set io_delay [expr {0.2 * $period}]
set platform $::env(FLOW_HOME)/platforms/asap7

# Read cells, macros and the netlist
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*.lib]] {
  read_liberty $lib
}
foreach lib [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $top

# Constrain with an ideal clock and 20% port budgets
create_clock -name clk -period $period [get_ports clk_i]
set data_inputs [lsearch -all -inline -not [all_inputs] [get_ports clk_i]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_load 3.898 [all_outputs]

# Leave resets out because they are unbuffered until placement
set_false_path -from [get_ports rst_ni]

# Report the worst setup path
report_checks -path_delay max -format full -fields {fanout} -digits 1 > $out_dir/sta_path.txt
set path_ends [find_timing_paths -path_delay max -group_path_count 1]
set summary [open $out_dir/sta.txt w]
if {[llength $path_ends] == 0} {
  puts $summary "slack none"
} else {
  set path_end [lindex $path_ends 0]
  set points [get_property $path_end points]
  set cells 0
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr cells
    }
  }
  puts $summary "slack [format %.1f [get_property $path_end slack]]"
  puts $summary "start [get_full_name [get_property $path_end startpoint]]"
  puts $summary "end [get_full_name [get_property $path_end endpoint]]"
  puts $summary "levels $cells"
}
close $summary
puts "sta: $top done"
exit
