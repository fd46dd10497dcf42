# Return path: read return buffer, merge and response switch

PRIM_F ?= rtl/prim/hf_prim.f

RETPATH_BUILD := $(BUILD)/retpath
RETPATH_RTL := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) \
               rtl/subch/hf_ecc_tables_pkg.sv rtl/subch/hf_ecc_check.sv \
               $(shell cat rtl/subch/retpath.f)
RETPATH_TB_PKG := dv/unit/retpath/retpath_tb_pkg.sv
RETPATH_TESTS := rdbuf rmw rsp_switch
# Select testbenches by name, for example RETPATH_RUNS=rmw, to build and run only those
RETPATH_RUNS ?= $(RETPATH_TESTS)
# Build the models without optimization, because the runs are short and every mutant of the
# unit rebuilds them
RETPATH_VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                  --x-assign unique --x-initial unique -j $(JOBS) \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TEST_TARGETS += test-retpath

.PHONY: test-retpath lint-retpath $(addprefix test-retpath-,$(RETPATH_TESTS))

test-retpath: $(addprefix test-retpath-,$(RETPATH_RUNS))

# Build and run one testbench
$(foreach test,$(RETPATH_TESTS),$(RETPATH_BUILD)/$(test)/Vtb): $(RETPATH_BUILD)/%/Vtb: \
    $(RETPATH_RTL) $(RETPATH_TB_PKG) dv/unit/retpath/tb_hf_%.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(RETPATH_VFLAGS) --Mdir $(@D) -o Vtb --top-module tb_hf_$* \
	  $(RETPATH_RTL) $(RETPATH_TB_PKG) dv/unit/retpath/tb_hf_$*.sv > $(@D)/build.log

$(addprefix test-retpath-,$(RETPATH_TESTS)): test-retpath-%: $(RETPATH_BUILD)/%/Vtb
	$< +verilator+seed+11 +verilator+rand+reset+2

# Lint the units alone and at two hosts and two subchannels
RETPATH_LINT := $(VERILATOR) --lint-only -Wall dv/unit/retpath/retpath_lint.vlt
RETPATH_BASE := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F))

lint-retpath:
	$(RETPATH_LINT) $(RETPATH_RTL) --top-module hf_rdbuf
	$(RETPATH_LINT) $(RETPATH_BASE) rtl/subch/hf_rmw.sv --top-module hf_rmw
	$(RETPATH_LINT) $(RETPATH_BASE) rtl/core/hf_rsp_switch.sv --top-module hf_rsp_switch
	$(RETPATH_LINT) $(RETPATH_RTL) dv/unit/retpath/retpath_lint_top.sv \
	  --top-module retpath_lint_top
	$(SLANG) -q $(RETPATH_RTL) dv/unit/retpath/retpath_lint_top.sv --top retpath_lint_top
