# Layout constraints at 425 MHz

current_design hf_pmc_pnr_top

set clk_name core_clock
set clk_period 2353.0

# Port budgets as fractions of the period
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
