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

export VERILOG_FILES = $(addprefix $(HF_ROOT)/,$(shell cat $(HF_ROOT)/rtl/hf_pmc.f)) \
  $(HF_ROOT)/syn/pnr/hf_pnr_pkg.sv $(HF_ROOT)/syn/pnr/tops/$(PNR_TOP).sv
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

# RAM macros behind the project's RAM wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib \
  $(LIB_DIR)/fakeram7_64x256.lib \
  $(LIB_DIR)/fakeram7_256x32.lib \
  $(LIB_DIR)/fakeram7_128x64.lib \
  $(LIB_DIR)/fakeram7_2048x39.lib \
  $(LIB_DIR)/fakeregfile_128x64.lib \
  $(LIB_DIR)/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, the macros have one Liberty view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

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

# Place the ports of a port-heavy top on two layers each way. With M4 and M5
# alone its die grows to hundreds of microns, and detailed routing of such a
# die took 5.7 GB for 3,000 cells.
ifeq ($(word 4,$(PNR_TOP_ROW)),dense)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

# Write the sign-off figures of every corner after the final report
export POST_FINAL_REPORT_TCL = $(HF_ROOT)/syn/pnr_signoff.tcl
