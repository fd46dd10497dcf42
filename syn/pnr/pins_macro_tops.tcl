# Port pins of a top that places a macro top

# Keep the top's pins off a die edge within 25 um of the macro top, from 10 um
# before the macro to 10 um past it or to the corner, so that no port has to
# cross the macro, over which M6 is the only horizontal layer
set hf_near 25.0
set hf_margin 10.0
set hf_block [ord::get_db_block]
set hf_dbu [$hf_block getDbUnitsPerMicron]
set hf_die [$hf_block getDieArea]
set hf_die_x0 [expr { double([$hf_die xMin]) / $hf_dbu }]
set hf_die_y0 [expr { double([$hf_die yMin]) / $hf_dbu }]
set hf_die_x1 [expr { double([$hf_die xMax]) / $hf_dbu }]
set hf_die_y1 [expr { double([$hf_die yMax]) / $hf_dbu }]
foreach hf_inst [$hf_block getInsts] {
  if { [lsearch -exact $::env(PNR_MACRO_TOPS) [[$hf_inst getMaster] getName]] < 0 } {
    continue
  }
  set hf_box [$hf_inst getBBox]
  set hf_mx0 [expr { double([$hf_box xMin]) / $hf_dbu }]
  set hf_my0 [expr { double([$hf_box yMin]) / $hf_dbu }]
  set hf_mx1 [expr { double([$hf_box xMax]) / $hf_dbu }]
  set hf_my1 [expr { double([$hf_box yMax]) / $hf_dbu }]
  set hf_x0 [expr { $hf_mx0 - $hf_die_x0 < $hf_near ? $hf_die_x0 : $hf_mx0 - $hf_margin }]
  set hf_y0 [expr { $hf_my0 - $hf_die_y0 < $hf_near ? $hf_die_y0 : $hf_my0 - $hf_margin }]
  set hf_x1 [expr { $hf_die_x1 - $hf_mx1 < $hf_near ? $hf_die_x1 : $hf_mx1 + $hf_margin }]
  set hf_y1 [expr { $hf_die_y1 - $hf_my1 < $hf_near ? $hf_die_y1 : $hf_my1 + $hf_margin }]
  if { $hf_mx0 - $hf_die_x0 < $hf_near } {
    exclude_io_pin_region -region "left:$hf_y0-$hf_y1"
  }
  if { $hf_die_x1 - $hf_mx1 < $hf_near } {
    exclude_io_pin_region -region "right:$hf_y0-$hf_y1"
  }
  if { $hf_my0 - $hf_die_y0 < $hf_near } {
    exclude_io_pin_region -region "bottom:$hf_x0-$hf_x1"
  }
  if { $hf_die_y1 - $hf_my1 < $hf_near } {
    exclude_io_pin_region -region "top:$hf_x0-$hf_x1"
  }
}
