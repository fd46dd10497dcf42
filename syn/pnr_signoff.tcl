# Sign-off figures of one layout top

# Load the routed design when run on its own, after the flow's final report
if {[ord::get_db_block] eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/hf_signoff.rpt w]
puts "signoff: writing $::env(REPORTS_DIR)/hf_signoff.rpt"

# Count logic cells and macros, leaving out fill, taps and end caps
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {$type eq "BLOCK"} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif {$type eq "CORE" && ![$master isFiller]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $cell_area]
puts $out [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# Take the worst setup and hold slack of every corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    sta::redirect_string_begin
    report_worst_slack -$min_max -corner $corner -digits 1
    set text [sta::redirect_string_end]
    if {![regexp {worst slack\s+(\S+)} $text -> slack]} {
      error "signoff: no $check slack for corner $corner"
    }
    puts $out "${check}_$corner $slack"
  }
}
close $out
