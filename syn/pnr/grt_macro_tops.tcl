# Global routing of a top that places other tops as macros

# Keep the hold repair budget of every top
source [file join [file dirname [info script]] hold_repair.tcl]

# Derate M6 by 10% instead of the platform's 25%. A macro top blocks M1 to
# M5, so the nets that cross it have M6 as their only horizontal layer.
set_global_routing_layer_adjustment M6 0.10
