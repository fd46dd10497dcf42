# Clock pin check of a dense top

# Find the middle of the bottom edge and the stretch kept clear around it
set hf_clock_clear $::env(PNR_CLOCK_CLEAR)
set hf_block [ord::get_db_block]
set hf_dbu [$hf_block getDbUnitsPerMicron]
set hf_die [$hf_block getDieArea]
set hf_middle [expr { ([$hf_die xMin] + [$hf_die xMax]) / 2.0 / $hf_dbu }]

# Check that clk_i sits on the bottom edge within PNR_CLOCK_SNAP um of the middle
set hf_clock [$hf_block findBTerm clk_i]
set hf_box [$hf_clock getBBox]
set hf_clock_x [expr { ([$hf_box xMin] + [$hf_box xMax]) / 2.0 / $hf_dbu }]
if { [$hf_box yMin] != [$hf_die yMin] || abs($hf_clock_x - $hf_middle) > $::env(PNR_CLOCK_SNAP) } {
  error "pins_clock_check: clk_i at ([format %.3f $hf_clock_x],\
    [expr { double([$hf_box yMin]) / $hf_dbu }]), not at the middle of the bottom edge"
}

# Check that no other signal pin on the bottom edge comes within the stretch
set hf_nearest ""
set hf_gap 1e9
foreach hf_bterm [$hf_block getBTerms] {
  if { $hf_bterm eq $hf_clock || [$hf_bterm getSigType] in {POWER GROUND} } {
    continue
  }
  set hf_box [$hf_bterm getBBox]
  if { [$hf_box yMin] != [$hf_die yMin] } {
    continue
  }
  set hf_x [expr { ([$hf_box xMin] + [$hf_box xMax]) / 2.0 / $hf_dbu }]
  if { abs($hf_x - $hf_clock_x) < $hf_gap } {
    set hf_gap [expr { abs($hf_x - $hf_clock_x) }]
    set hf_nearest [$hf_bterm getName]
  }
}
if { $hf_gap < $hf_clock_clear } {
  error "pins_clock_check: $hf_nearest lies [format %.3f $hf_gap] um from clk_i,\
    within the $hf_clock_clear um kept clear"
}
puts "pins_clock_check: clk_i at [format %.3f $hf_clock_x] um on the bottom edge,\
  nearest pin $hf_nearest [format %.3f $hf_gap] um away"
