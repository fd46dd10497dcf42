# Layout of the reduced build

HF_ROOT ?= $(realpath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
export DESIGN_NAME = hf_pmc_pnr_top
export DESIGN_NICKNAME = hf_pmc

export VERILOG_FILES = $(addprefix $(HF_ROOT)/,$(shell cat $(HF_ROOT)/rtl/hf_pmc.f)) \
  $(HF_ROOT)/syn/pnr/hf_pmc_pnr_top.sv
export SDC_FILE = $(HF_ROOT)/syn/pnr/constraint.sdc

# Read with slang and keep repeated slices as one module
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
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
