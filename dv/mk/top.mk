# Top-level testbench on the default and minimal builds

TOP_DIR := $(BUILD)/top
TOP_MIN_DIR := $(BUILD)/top_min
TOP_RTL_F ?= $(RTL_F)
TOP_COVER_FILES := $(shell cat dv/cover/hf_cover.f)
TOP_TB_FILES := dv/tb/hf_tb.vlt dv/cover/hf_cover.vlt $(TOP_COVER_FILES) dv/tb/hf_tb_pkg.sv \
                dv/tb/hf_tb_host.sv dv/tb/hf_tb_axi_mem.sv dv/tb/hf_tb_apb.sv dv/tb/hf_tb_top.sv
TOP_C_FILES := dv/model/hf_rs.c dv/model/hf_aes.c dv/model/hf_model.c dv/model/hf_model_err.c \
               dv/tb/hf_tb_regs.c dv/cover/hf_cover_exit.cpp
TOP_LIST := dv/tests/top_tests.txt
TOP_KNOWN := dv/tests/known_issues.txt
TOP_RUN_JOBS ?= $(JOBS)
# The longest tests, started first in this order
TOP_FIRST := timeout msi ext_random counts evq_overflow ptl_uncorr reg_map inject prst_rmw_degraded \
             prst_rmw_drain prst_rmw_abort dev_refused prst_rmw_fatal dev_fail throughput_dead \
             prst_target_low throughput random
TOP_SRCS := $(shell cat $(TOP_RTL_F)) $(TOP_TB_FILES) $(TOP_C_FILES) dv/model/hf_rs.h \
            dv/model/hf_model.h dv/tb/hf_tb_tests_regs.svh dv/tb/hf_tb_tests_ext.svh \
            dv/tb/hf_tb_tests_contain.svh dv/tb/hf_tb_tests_corr.svh sw/include/hf_pmc_regs.h \
            dv/tb/cold_objs.mk
TOP_SRCS += dv/cover/hf_cover.f dv/model/hf_model_err.h dv/model/hf_aes.h dv/tb/hf_tb_tests_err.svh \
            dv/tb/hf_tb_tests_scrub.svh dv/tb/hf_tb_tests_random.svh dv/tb/hf_tb_tests_cover.svh \
            dv/tb/hf_tb_tests_edge.svh dv/tb/hf_tb_tests_silent.svh
# Line, branch and cover property counts are built into both binaries, so make test writes
# the data that make coverage reads. Per-instance counts keep each host's and each
# subchannel's cover points apart. A test ends through exit() in the model, so the link
# wraps exit() to write the data first (dv/cover/hf_cover_exit.cpp).
TOP_COVER_FLAGS ?= --coverage-line --coverage-user --coverage-per-instance -LDFLAGS -Wl,--wrap=exit
# Design warnings are reported by make lint, so only errors stop this build. Verilator only
# writes the model here, one C++ file per piece without grouping, and the compile runs under
# the calling make's job server. Code that runs once at start-up, and the test program
# (dv/tb/cold_objs.mk), is compiled without optimization to save build time. The model
# itself is compiled at -O1, because gcc spends about four times as long on the generated
# files at -O2 and that costs more than the slower tests. The alias query limit stops gcc's
# value numbering from walking the long straight-line evaluation functions, which took half
# the compile time of the largest files and barely changes the object code.
TOP_VFLAGS := +incdir+$(CURDIR)/dv/tb --cc --exe --main --timing --assert --x-assign unique \
              --x-initial unique -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
              --top-module hf_tb_top --output-groups 0 $(TOP_COVER_FLAGS) -CFLAGS -I$(CURDIR)/dv/model \
              -CFLAGS -I$(CURDIR)/sw/include
TOP_CXX_FLAGS := -f Vhf_tb_top.mk -f $(CURDIR)/dv/tb/cold_objs.mk VM_PARALLEL_BUILDS=1 \
                 "OPT_FAST=-O1 --param=sccvn-max-alias-queries-per-access=50" OPT_SLOW=-O0 \
                 OPT_GLOBAL=-O2

# Verilate and compile one build; a make without a job server compiles JOBS files at a time
define TOP_BUILD
	@mkdir -p $(@D)
	@echo "top: building the $(1) build"
	@start=$$(date +%s); \
	$(VERILATOR) $(TOP_VFLAGS) $(2) --Mdir $(@D) -f $(TOP_RTL_F) $(TOP_TB_FILES) \
	  $(TOP_C_FILES) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "top: $(1) build verilated in $$(($$(date +%s) - start)) s"
	+@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(@D) $(TOP_CXX_FLAGS) \
	  $$(case "$$MAKEFLAGS" in *jobserver*) ;; *) echo -j$(JOBS) ;; esac) \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "top: $(1) build compiled in $$(($$(date +%s) - start)) s"
endef

TEST_TARGETS += test-top

.PHONY: test-top test-top-default test-top-minimal

$(TOP_DIR)/Vhf_tb_top: $(TOP_SRCS) dv/mk/top.mk
	$(call TOP_BUILD,default,)

$(TOP_MIN_DIR)/Vhf_tb_top: $(TOP_SRCS) dv/mk/top.mk
	$(call TOP_BUILD,minimal,+define+HF_BUILD_MINIMAL)

test-top-default: $(TOP_DIR)/Vhf_tb_top
	dv/tb/run_tests.sh $< $(TOP_LIST) $(TOP_KNOWN) default $(TOP_RUN_JOBS) "$(TOP_FIRST)"

test-top-minimal: $(TOP_MIN_DIR)/Vhf_tb_top
	dv/tb/run_tests.sh $< $(TOP_LIST) $(TOP_KNOWN) minimal $(TOP_RUN_JOBS) "$(TOP_FIRST)"

# Build both binaries side by side, then run the tests
test-top:
	+$(MAKE) -j$(JOBS) --no-print-directory $(TOP_DIR)/Vhf_tb_top $(TOP_MIN_DIR)/Vhf_tb_top
	@status=0; \
	dv/tb/run_tests.sh $(TOP_DIR)/Vhf_tb_top $(TOP_LIST) $(TOP_KNOWN) default $(TOP_RUN_JOBS) "$(TOP_FIRST)" || status=1; \
	dv/tb/run_tests.sh $(TOP_MIN_DIR)/Vhf_tb_top $(TOP_LIST) $(TOP_KNOWN) minimal $(TOP_RUN_JOBS) "$(TOP_FIRST)" || status=1; \
	exit $$status
