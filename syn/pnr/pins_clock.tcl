# Clock pin of a dense top

# Fix clk_i at the middle of the bottom edge and keep every other pin
# PNR_CLOCK_CLEAR um away on either side. Placed among the configuration pins
# at 18 to the micron, the clock route broke M4 spacing to the pins beside it.
set hf_clock_clear $::env(PNR_CLOCK_CLEAR)
set hf_block [ord::get_db_block]
set hf_dbu [$hf_block getDbUnitsPerMicron]
set hf_die [$hf_block getDieArea]
set hf_clock_x [expr { ([$hf_die xMin] + [$hf_die xMax]) / 2.0 / $hf_dbu }]
set hf_clock_y [expr { double([$hf_die yMin]) / $hf_dbu }]
place_pin -pin_name clk_i -layer [lindex $::env(IO_PLACER_V) 0] \
  -location [list $hf_clock_x $hf_clock_y] -force_to_die_boundary

# Keep the other pins off the stretch around it. The placer may move clk_i
# onto a track up to PNR_CLOCK_SNAP um from the middle (the tolerance of
# pins_clock_check.tcl), so the stretch is that much wider on either side.
set hf_clock_snap $::env(PNR_CLOCK_SNAP)
set hf_clock_x0 [expr { $hf_clock_x - $hf_clock_clear - $hf_clock_snap }]
set hf_clock_x1 [expr { $hf_clock_x + $hf_clock_clear + $hf_clock_snap }]
exclude_io_pin_region -region "bottom:$hf_clock_x0-$hf_clock_x1"
