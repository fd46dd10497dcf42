# Power grid of a top that places other tops as macros

# Take the platform's grid, whose macro grids join the RAM macros' M4 pins to
# its M5 straps
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Join the M5 pins of each macro top to the M6 straps that run over it. A
# macro top routes no higher than M5, so M6 is free above it.
define_pdn_grid -name {macro_tops} -voltage_domains {CORE} -macro \
  -cells $::env(PNR_MACRO_TOPS) -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {macro_tops} -layers {M5 M6}
