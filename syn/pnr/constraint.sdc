# Layout constraints at 425 MHz

set clk_name core_clock
set clk_period 2353.0

# Port budgets
# Every layout top is a unit whose ports face another unit on the same clock.
# The maximum input budget of 20% of the period stands for the driving unit's
# clock-to-output and the wire between the units, and the maximum output
# budget of 20% for the wire and the receiving flop's setup. A path between a
# port and a flop therefore keeps 80% of the period, and a path straight
# through the unit 60%.
set in_max [expr {0.20 * $clk_period}]
set out_max [expr {0.20 * $clk_period}]

# Check hold against the earliest arrival a neighbour can make
# A neighbour that drives its port straight from a flop changes it one
# clock-to-output after the edge. The shortest of the platform's flops at the
# fast corner is 32.2 ps (DFFHQNx1, 5 ps clock slew, 0.72 fF), so inputs may
# change 30 ps after the edge. The receiving flop's own path lies in its unit
# and is not counted here. An output must stay until the receiving flop's
# hold has passed, at most 17.1 ps at the fast corner for clock and data
# slews up to 40 ps, so the minimum output delay is minus 20 ps.
set in_min 30.0
set out_min -20.0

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
