# Layout constraints at 425 MHz

set clk_name core_clock
set clk_period 2353.0

# Port budgets as fractions of the period
# Every layout top is a unit whose ports face another unit on the same clock.
# The input budget of 20% stands for the driving unit's clock-to-output and
# the wire between the units, and the output budget of 20% for the wire and
# the receiving flop's setup. A path between a port and a flop therefore keeps
# 80% of the period, and a path straight through the unit 60%. The 5% minimum
# stands for the earliest change of a neighbouring flop and the shortest path
# in front of the receiving one, so hold is checked against real arrivals.
set in_max [expr {0.20 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.20 * $clk_period}]
set out_min [expr {0.05 * $clk_period}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# Take the port delays from the clock at one of the unit's own flops
# The neighbouring unit's flops hang on the same clock tree, so they see about
# the same insertion delay. Budgets taken from the ideal clock edge would put
# every input one insertion delay too early at a propagated flop, which
# failed hold on every input flop of the firewall after clock tree synthesis.
# The first clock pin by name is used, so the choice is repeatable.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend flop_clock_pins [get_full_name $pin]
}
if {[llength $flop_clock_pins] == 0} {
  error "constraint.sdc: no flop to take the port budgets from"
}
set reference [get_pins [lindex [lsort -dictionary $flop_clock_pins] 0]]

# Bound every data input and output at both corners
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock $clk_name -reference_pin $reference $data_inputs
set_input_delay -min $in_min -clock $clk_name -reference_pin $reference $data_inputs
set_output_delay -max $out_max -clock $clk_name -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock $clk_name -reference_pin $reference [all_outputs]
