# Register block unit test on the default and minimal builds

REGS_DIR := $(BUILD)/regs
REGS_TB := dv/unit/regs/tb_hf_regs.sv
REGS_C := dv/tb/hf_tb_regs.c
REGS_RTL := rtl/pkg/hf_pkg.sv rtl/core/hf_regs_pkg.sv rtl/core/hf_regs_cfg.sv rtl/core/hf_regs.sv
REGS_SRCS := $(REGS_RTL) $(REGS_TB) $(REGS_C) sw/include/hf_pmc_regs.h
REGS_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	-Wno-lint -Wno-style --timescale 1ns/1ps --top-module tb_hf_regs -j $(JOBS) \
	-CFLAGS -I$(CURDIR)/sw/include -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
REGS_RUNFLAGS := +verilator+seed+1 +verilator+rand+reset+2
# Select builds, for example REGS_RUNS=minimal, to build and run only those
REGS_RUNS ?= default minimal

.PHONY: test-regs
TEST_TARGETS += test-regs

$(REGS_DIR)/default/Vtb_hf_regs: $(REGS_SRCS) dv/mk/regs.mk
	@mkdir -p $(@D)
	@echo "regs: building the default build"
	@$(VERILATOR) $(REGS_VFLAGS) --Mdir $(@D) $(REGS_RTL) $(REGS_TB) $(REGS_C) \
		> $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(REGS_DIR)/minimal/Vtb_hf_regs: $(REGS_SRCS) dv/mk/regs.mk
	@mkdir -p $(@D)
	@echo "regs: building the minimal build"
	@$(VERILATOR) $(REGS_VFLAGS) +define+HF_BUILD_MINIMAL --Mdir $(@D) $(REGS_RTL) \
		$(REGS_TB) $(REGS_C) > $(@D)/build.log 2>&1 \
		|| (tail -40 $(@D)/build.log; exit 1)

# Run both builds and fail at the end, or stop at the first failure under FAIL_FAST
test-regs: $(foreach build,$(REGS_RUNS),$(REGS_DIR)/$(build)/Vtb_hf_regs)
	@status=0; \
	for build in $(REGS_RUNS); do \
	  echo "regs: running the $$build build"; \
	  log=$(REGS_DIR)/$$build/run.log; \
	  $(REGS_DIR)/$$build/Vtb_hf_regs $(REGS_RUNFLAGS) > $$log 2>&1; \
	  rc=$$?; \
	  grep -E "^regs(_minimal)?: [0-9]+ passed" $$log || echo "regs: $$build printed no result line"; \
	  if [ $$rc -ne 0 ] || ! grep -qE "^regs(_minimal)?: [0-9]+ passed, 0 failed" $$log; then \
	    echo "regs: $$build build failed with status $$rc"; \
	    grep -m 10 -E "ERROR|%Error|%Fatal|Assertion" $$log; \
	    status=1; \
	  fi; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	exit $$status
