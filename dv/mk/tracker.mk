# Tracker unit tests and lint

TRACKER_DIR := $(BUILD)/tracker
TRACKER_F := rtl/core/tracker.f
TRACKER_TB := dv/unit/tracker/tb_tracker.sv
TRACKER_SMALL_TOP := dv/unit/tracker/hf_tracker_small.sv
TRACKER_TESTS := alloc wbuf bank snap reset burst
TRACKER_SEED ?= 1
# Select tests by name, for example TRACKER_RUNS=snap, to run only those
TRACKER_RUNS ?= $(TRACKER_TESTS)
TRACKER_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F) $(TRACKER_F)) $(TRACKER_TB)
TRACKER_VFLAGS := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --top-module tb_tracker -j $(JOBS) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TRACKER_RUNFLAGS := +seed=$(TRACKER_SEED) +verilator+rand+reset+2 +verilator+seed+$(TRACKER_SEED)

.PHONY: test-tracker test-tracker-small lint-tracker
TEST_TARGETS += test-tracker

# Build one testbench binary per configuration
$(TRACKER_DIR)/full/Vtb_tracker: $(TRACKER_SRCS) dv/mk/tracker.mk
	@mkdir -p $(@D)
	@echo "tracker: building the default configuration"
	@$(VERILATOR) $(TRACKER_VFLAGS) --Mdir $(@D) rtl/pkg/hf_pkg.sv -f $(PRIM_F) -f $(TRACKER_F) \
		$(TRACKER_TB) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(TRACKER_DIR)/small/Vtb_tracker: $(TRACKER_SRCS) dv/mk/tracker.mk
	@mkdir -p $(@D)
	@echo "tracker: building two hosts and two subchannels"
	@$(VERILATOR) $(TRACKER_VFLAGS) +define+TB_SMALL --Mdir $(@D) rtl/pkg/hf_pkg.sv -f $(PRIM_F) \
		-f $(TRACKER_F) $(TRACKER_TB) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# Run every test and fail at the end, or stop at the first failure under FAIL_FAST
define tracker_run
	@status=0; \
	for t in $(TRACKER_RUNS); do \
	  $(1)/Vtb_tracker +test=$$t $(TRACKER_RUNFLAGS) > $(1)/$$t.log 2>&1 || status=1; \
	  grep -E "^trk_.*(passed|  )|ERROR|%Error|%Fatal" $(1)/$$t.log | head -20; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	exit $$status
endef

test-tracker: $(TRACKER_DIR)/full/Vtb_tracker
	$(call tracker_run,$(TRACKER_DIR)/full)

test-tracker-small: $(TRACKER_DIR)/small/Vtb_tracker
	$(call tracker_run,$(TRACKER_DIR)/small)

lint-tracker:
	$(VERILATOR) --lint-only -Wall --top-module hf_tracker rtl/lint/hf_lint.vlt \
		rtl/pkg/hf_pkg.sv -f $(PRIM_F) -f $(TRACKER_F)
	$(VERILATOR) --lint-only -Wall --top-module hf_tracker_small rtl/lint/hf_lint.vlt \
		rtl/pkg/hf_pkg.sv -f $(PRIM_F) -f $(TRACKER_F) $(TRACKER_SMALL_TOP)
	$(SLANG) --quiet --top hf_tracker rtl/pkg/hf_pkg.sv $$(cat $(PRIM_F) $(TRACKER_F))
	$(SLANG) --quiet --top hf_tracker_small rtl/pkg/hf_pkg.sv $$(cat $(PRIM_F) $(TRACKER_F)) \
		$(TRACKER_SMALL_TOP)
