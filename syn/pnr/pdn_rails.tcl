# Power grid with spaced rail vias

# Give every M1-M2 connection of the grid below the rail via pitch instead of
# the minimum cut pitch. The two rails overlap along the whole row, so the
# platform's grids put a V1 cut every 36 nm, about 100 on each square micron,
# and detailed routing loads them into each routing tile of a batch at once.
rename add_pdn_connect hf_platform_add_pdn_connect
proc add_pdn_connect {args} {
  set layers [lindex $args [expr {[lsearch -exact $args -layers] + 1}]]
  if {$layers eq {M1 M2} && [lsearch -exact $args -cut_pitch] < 0} {
    set pitch $::env(PNR_RAIL_VIA_PITCH)
    lappend args -cut_pitch [list $pitch $pitch]
  }
  hf_platform_add_pdn_connect {*}$args
}

# Build the grid of the top
source $::env(PNR_GRID_TCL)
