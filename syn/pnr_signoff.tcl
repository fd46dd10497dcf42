# Sign-off figures of one layout top

# Load the routed design when run on its own, after the flow's final report
if {[ord::get_db_block] eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_1_fill.sdc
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

# Take the worst slack over every path group of one check and corner
proc worst_group_slack {min_max corner} {
  sta::redirect_string_begin
  report_checks -path_delay $min_max -corner $corner -format slack_only
  set text [sta::redirect_string_end]
  set worst ""
  foreach line [split $text "\n"] {
    if {[regexp {^\S+\s+(-?[0-9.]+)\s*$} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst eq ""} {
    error "signoff: no $min_max slack for corner $corner"
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  puts $out "setup_$corner [worst_group_slack max $corner]"
  puts $out "hold_$corner [worst_group_slack min $corner]"
}
close $out
