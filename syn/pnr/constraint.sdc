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

# Bound every data input and output at both corners
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock $clk_name $data_inputs
set_input_delay -min $in_min -clock $clk_name $data_inputs
set_output_delay -max $out_max -clock $clk_name [all_outputs]
set_output_delay -min $out_min -clock $clk_name [all_outputs]
