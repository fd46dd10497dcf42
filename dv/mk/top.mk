# Top-level testbench on the default and minimal builds

TOP_DIR := $(BUILD)/top
TOP_MIN_DIR := $(BUILD)/top_min
TOP_RTL_F ?= $(RTL_F)
TOP_TB_FILES := dv/tb/hf_tb.vlt dv/tb/hf_tb_pkg.sv dv/tb/hf_tb_host.sv dv/tb/hf_tb_axi_mem.sv \
                dv/tb/hf_tb_apb.sv dv/tb/hf_tb_top.sv
TOP_C_FILES := dv/model/hf_rs.c dv/model/hf_model.c dv/model/hf_model_err.c dv/tb/hf_tb_regs.c
TOP_LIST := dv/tests/top_tests.txt
TOP_KNOWN := dv/tests/known_issues.txt
TOP_RUN_JOBS ?= $(JOBS)
TOP_SRCS := $(shell cat $(TOP_RTL_F)) $(TOP_TB_FILES) $(TOP_C_FILES) dv/model/hf_rs.h \
            dv/model/hf_model.h dv/tb/hf_tb_tests_regs.svh dv/tb/hf_tb_tests_ext.svh \
            dv/tb/hf_tb_tests_contain.svh dv/tb/hf_tb_tests_corr.svh sw/include/hf_pmc_regs.h
TOP_SRCS += dv/model/hf_model_err.h dv/tb/hf_tb_tests_err.svh dv/tb/hf_tb_tests_scrub.svh
# Design warnings are reported by make lint, so only errors stop this build. Code that runs
# once at start-up is compiled without optimization to save build time.
TOP_VFLAGS := +incdir+$(CURDIR)/dv/tb --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
              -Wno-lint -Wno-style --timescale 1ns/1ps --top-module hf_tb_top -j $(JOBS) \
              -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/sw/include -MAKEFLAGS VM_PARALLEL_BUILDS=1 \
              -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2

TEST_TARGETS += test-top

.PHONY: test-top test-top-default test-top-minimal

$(TOP_DIR)/Vhf_tb_top: $(TOP_SRCS) dv/mk/top.mk
	@mkdir -p $(@D)
	@echo "top: building the default build"
	$(VERILATOR) $(TOP_VFLAGS) --Mdir $(@D) -f $(TOP_RTL_F) $(TOP_TB_FILES) $(TOP_C_FILES) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(TOP_MIN_DIR)/Vhf_tb_top: $(TOP_SRCS) dv/mk/top.mk
	@mkdir -p $(@D)
	@echo "top: building the minimal build"
	$(VERILATOR) $(TOP_VFLAGS) +define+HF_BUILD_MINIMAL --Mdir $(@D) -f $(TOP_RTL_F) \
	  $(TOP_TB_FILES) $(TOP_C_FILES) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-top-default: $(TOP_DIR)/Vhf_tb_top
	dv/tb/run_tests.sh $< $(TOP_LIST) $(TOP_KNOWN) default $(TOP_RUN_JOBS)

test-top-minimal: $(TOP_MIN_DIR)/Vhf_tb_top
	dv/tb/run_tests.sh $< $(TOP_LIST) $(TOP_KNOWN) minimal $(TOP_RUN_JOBS)

# Build both binaries side by side, then run the tests
test-top:
	+$(MAKE) -j2 --no-print-directory $(TOP_DIR)/Vhf_tb_top $(TOP_MIN_DIR)/Vhf_tb_top
	@status=0; \
	dv/tb/run_tests.sh $(TOP_DIR)/Vhf_tb_top $(TOP_LIST) $(TOP_KNOWN) default $(TOP_RUN_JOBS) || status=1; \
	dv/tb/run_tests.sh $(TOP_MIN_DIR)/Vhf_tb_top $(TOP_LIST) $(TOP_KNOWN) minimal $(TOP_RUN_JOBS) || status=1; \
	exit $$status
