# Layout of one top of the two-host, two-subchannel build

HF_ROOT ?= $(realpath $(dir $(DESIGN_CONFIG))/../..)

# Look up the top's floorplan utilization in the list of layout tops
PNR_TOP_ROW := $(shell awk '$$1 == "$(PNR_TOP)"' $(HF_ROOT)/syn/pnr/tops.txt)
ifeq ($(PNR_TOP_ROW),)
  $(error $(PNR_TOP) is not listed in syn/pnr/tops.txt)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

# Take the top's wrapper where it has one. A top that another top places as
# a macro is its unit itself, because the macro is matched by module name.
# The AES pipelines are read from their own list for as long as the block's
# list does not hold them.
HF_RTL_FILES := $(shell cat $(HF_ROOT)/rtl/hf_pmc.f)
HF_CRYPTO_FILES := $(filter-out $(HF_RTL_FILES),$(shell cat $(HF_ROOT)/rtl/crypto/crypto.f))
export VERILOG_FILES = $(addprefix $(HF_ROOT)/,$(HF_RTL_FILES) $(HF_CRYPTO_FILES)) \
  $(HF_ROOT)/syn/pnr/hf_pnr_pkg.sv $(wildcard $(HF_ROOT)/syn/pnr/tops/$(PNR_TOP).sv)
export SDC_FILE = $(HF_ROOT)/syn/pnr/constraint.sdc

# Read with slang, keep repeated modules as one, and leave ABC to the mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Map with the area script of ABC. The speed script repeats its mapping five
# times, and with it one host port alone took about an hour in ABC.
export ABC_AREA = 1

# Skip full-adder cell mapping so adders keep the Kogge-Stone map of synthesis
export ADDER_MAP_FILE =

# Layout tops that this top places as hard macros, and the tops that place it
comma := ,
PNR_MACRO_TOPS := $(subst $(comma), ,$(word 7,$(PNR_TOP_ROW)))
PNR_MACRO_USERS := $(shell awk '!/^\#/ && NF >= 7 && index("," $$7 ",", ",$(PNR_TOP),") { print $$1 }' \
  $(HF_ROOT)/syn/pnr/tops.txt)

# Abstracts of the macro tops, written by their own layout runs
HF_PNR_BUILD ?= $(HF_ROOT)/build/pnr
PNR_MACRO_DIRS := $(foreach top,$(PNR_MACRO_TOPS),$(HF_PNR_BUILD)/$(top)/results/asap7/$(top)/base)
PNR_MACRO_LEFS := $(foreach top,$(PNR_MACRO_TOPS),$(HF_PNR_BUILD)/$(top)/results/asap7/$(top)/base/$(top).lef)
PNR_MACRO_WC_LIBS := $(patsubst %.lef,%_WC.lib,$(PNR_MACRO_LEFS))
PNR_MACRO_BC_LIBS := $(patsubst %.lef,%_BC.lib,$(PNR_MACRO_LEFS))
PNR_MACRO_MISSING := $(filter-out $(wildcard $(PNR_MACRO_LEFS) $(PNR_MACRO_WC_LIBS) $(PNR_MACRO_BC_LIBS)), \
  $(PNR_MACRO_LEFS) $(PNR_MACRO_WC_LIBS) $(PNR_MACRO_BC_LIBS))
ifneq ($(PNR_MACRO_MISSING),)
  $(error $(PNR_TOP) places $(PNR_MACRO_TOPS) as a macro, and its abstract is missing: \
    $(PNR_MACRO_MISSING). Run make pnr PNR_TOP=$(PNR_MACRO_TOPS) first)
endif

# RAM macros behind the project's RAM wrappers
HF_RAM_LIBS = $(LIB_DIR)/fakeram7_256x256.lib \
  $(LIB_DIR)/fakeram7_64x256.lib \
  $(LIB_DIR)/fakeram7_256x32.lib \
  $(LIB_DIR)/fakeram7_128x64.lib \
  $(LIB_DIR)/fakeram7_2048x39.lib \
  $(LIB_DIR)/fakeregfile_128x64.lib \
  $(LIB_DIR)/fakeregfile_64x64.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PNR_MACRO_LEFS)
export GDS_ALLOW_EMPTY = fake.*
export ADDITIONAL_GDS = $(wildcard $(addsuffix /6_final.gds,$(PNR_MACRO_DIRS)))

# Synthesis reads the macros' slow views, which also leave their modules as
# black boxes
export ADDITIONAL_LIBS = $(HF_RAM_LIBS) $(PNR_MACRO_WC_LIBS)

# Slow and fast corners. The RAM macros have one Liberty view for both, and
# a macro top has one view per corner from its own layout.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(HF_RAM_LIBS) $(PNR_MACRO_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(HF_RAM_LIBS) $(PNR_MACRO_BC_LIBS)

# Power a macro top with a ring and M5 pins and keep its routing below M6,
# where the top that places it runs its M6 straps over the macro and joins
# them to those pins. That top places the macro in a corner and keeps its own
# pins off the die edges beside it.
PNR_PIN_SCRIPTS :=
ifneq ($(PNR_MACRO_USERS),)
  PNR_OWN_PDN = $(HF_ROOT)/syn/pnr/pdn_macro_top.tcl
  export PDN_TCL = $(PNR_OWN_PDN)
  export MAX_ROUTING_LAYER = M5
endif
ifneq ($(PNR_MACRO_TOPS),)
  export PNR_MACRO_TOPS
  PNR_OWN_PDN = $(HF_ROOT)/syn/pnr/pdn_macro_tops.tcl
  export PDN_TCL = $(PNR_OWN_PDN)
  export MACRO_PLACEMENT_TCL = $(HF_ROOT)/syn/pnr/place_macro_tops.tcl
  PNR_PIN_SCRIPTS += $(HF_ROOT)/syn/pnr/pins_macro_tops.tcl
endif

# Optionally space the grid's M1-M2 rail vias PNR_RAIL_VIA_PITCH um apart
# (for example make pnr PNR_RAIL_VIA_PITCH=0.216). Detailed routing holds the
# shapes of a quarter of the die at once, and at the minimum cut pitch these
# vias are about half of them. The return buffer's slot store, on a 217 um
# die, ran out of the machine's 24 GB in detailed routing without it.
ifeq ($(PNR_TOP),hf_pnr_rdbuf_slots)
  PNR_RAIL_VIA_PITCH ?= 0.216
endif
ifneq ($(PNR_RAIL_VIA_PITCH),)
  export PNR_RAIL_VIA_PITCH
  export PNR_GRID_TCL = $(or $(PNR_OWN_PDN),$(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl)
  export PDN_TCL = $(HF_ROOT)/syn/pnr/pdn_rails.tcl
endif

# Units that reach a macro top through its wrapper, as unit and top pairs.
# Synthesis keeps such a unit a black box and then retypes it to the macro.
PNR_MACRO_UNITS := $(shell awk -v tops="$(PNR_MACRO_TOPS)" \
  'BEGIN { split(tops, list, " "); for (i in list) wanted[list[i]] = 1 } \
  !/^\#/ && ($$1 in wanted) && $$2 != $$1 { print $$2, $$1 }' $(HF_ROOT)/syn/pnr/tops.txt)
ifneq ($(PNR_MACRO_UNITS),)
  export PNR_MACRO_UNITS
  export SYNTH_BLACKBOXES = $(filter-out $(PNR_MACRO_TOPS),$(PNR_MACRO_UNITS))
  export SYNTH_CANONICALIZE_TCL = $(HF_ROOT)/syn/pnr/synth_macro_tops.tcl
endif

# Floorplan and placement
# A unit with many ports and little logic gets a low utilization, because
# its die must be wide enough to take every port on its edge.
export CORE_UTILIZATION = $(word 3,$(PNR_TOP_ROW))
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = $(or $(word 6,$(PNR_TOP_ROW)),0.55)

# Keep macros apart by the halo of the top's row, and block only 2 um around
# each. The channel between two macros then takes the hold buffers of their
# write pins, which detailed placement found no room for with macros abutted.
export MACRO_PLACE_HALO = $(or $(word 5,$(PNR_TOP_ROW)),2) $(or $(word 5,$(PNR_TOP_ROW)),2)
export MACRO_BLOCKAGE_HALO = 2

# Repair hold to 20 ps above zero after clock tree synthesis and global
# routing. The fakeram7 and fakeregfile views ask 50 ps of hold at both
# corners, so a write-data flop that feeds a macro directly clears hold by
# little at BC, and the skew of the routed clock tree can take the rest.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(HF_ROOT)/syn/pnr/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HF_ROOT)/syn/pnr/hold_repair.tcl

# Give global routing more of M6 in a top that places a macro top, because
# M6 is the only horizontal layer over the macro
ifneq ($(PNR_MACRO_TOPS),)
  export PRE_GLOBAL_ROUTE_TCL = $(HF_ROOT)/syn/pnr/grt_macro_tops.tcl
endif

# Place the ports of a port-heavy top on two layers each way. With M4 and M5
# alone its die grows to hundreds of microns, and detailed routing of such a
# die took 5.7 GB for 3,000 cells.
ifeq ($(word 4,$(PNR_TOP_ROW)),dense)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

# Fix the clock pin of a dense top at the middle of its bottom edge, with no
# other pin within 5 um of it, and check the placement after the pin placer.
# The placer may put the clock pin up to 0.1 um off the middle, onto a track.
ifeq ($(word 4,$(PNR_TOP_ROW)),dense)
  export PNR_CLOCK_CLEAR = 5
  export PNR_CLOCK_SNAP = 0.1
  PNR_PIN_SCRIPTS += $(HF_ROOT)/syn/pnr/pins_clock.tcl
  export POST_IO_PLACEMENT_TCL = $(HF_ROOT)/syn/pnr/pins_clock_check.tcl
endif

# Pin constraints of the top, applied before the pin placer
ifneq ($(strip $(PNR_PIN_SCRIPTS)),)
  export PNR_PIN_SCRIPTS := $(strip $(PNR_PIN_SCRIPTS))
  export PRE_IO_PLACEMENT_TCL = $(HF_ROOT)/syn/pnr/pins.tcl
endif

# Write the sign-off figures of every corner after the final report
export POST_FINAL_REPORT_TCL = $(HF_ROOT)/syn/pnr_signoff.tcl
