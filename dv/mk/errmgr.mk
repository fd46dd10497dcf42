# Error manager unit test, lint and elaboration

PRIM_F ?= rtl/prim/hf_prim.f

ERRMGR_BUILD := $(BUILD)/errmgr
ERRMGR_RTL := rtl/core/hf_err_poison.sv rtl/core/hf_err_count.sv rtl/core/hf_err_evq.sv \
              rtl/core/hf_err_mgr.sv
ERRMGR_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) $(ERRMGR_RTL)
ERRMGR_TB := dv/unit/errmgr/errmgr_model_pkg.sv dv/unit/errmgr/tb_hf_err_mgr.sv
ERRMGR_LINT_TOP := dv/unit/errmgr/hf_err_mgr_lint_top.sv
ERRMGR_SEEDS := 1 2 3
# Select seeds, for example ERRMGR_RUNS=2, to run only those
ERRMGR_RUNS ?= $(ERRMGR_SEEDS)
ERRMGR_VFLAGS := --binary --timing --assert -Wall -j $(JOBS) --x-assign unique --x-initial unique \
                 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(ERRMGR_BUILD)/Vtb_hf_err_mgr: $(ERRMGR_SRCS) $(ERRMGR_TB) dv/unit/errmgr/errmgr.vlt dv/mk/errmgr.mk
	@echo "errmgr: building testbench"
	@mkdir -p $(ERRMGR_BUILD)
	@$(VERILATOR) $(ERRMGR_VFLAGS) --Mdir $(ERRMGR_BUILD) --top-module tb_hf_err_mgr -o Vtb_hf_err_mgr \
	  dv/unit/errmgr/errmgr.vlt $(ERRMGR_SRCS) $(ERRMGR_TB) > $(ERRMGR_BUILD)/build.log 2>&1 \
	  || { tail -40 $(ERRMGR_BUILD)/build.log; exit 1; }

# Run every seed, then add up the results of all seeds
.PHONY: test-errmgr lint-errmgr elab-errmgr
test-errmgr: $(ERRMGR_BUILD)/Vtb_hf_err_mgr
	@status=0; \
	rm -f $(ERRMGR_BUILD)/run_*.log; \
	for seed in $(ERRMGR_RUNS); do \
	  echo "errmgr: running seed $$seed"; \
	  $(ERRMGR_BUILD)/Vtb_hf_err_mgr +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(ERRMGR_BUILD)/run_$$seed.log 2>&1 || status=1; \
	  grep -E "^errmgr: (\[.*\] done|FAIL)|^test-errmgr|%Error" $(ERRMGR_BUILD)/run_$$seed.log; \
	  grep -q "^test-errmgr: " $(ERRMGR_BUILD)/run_$$seed.log || { echo "errmgr: seed $$seed gave no result"; status=1; }; \
	  grep -q "^test-errmgr: [0-9]* passed, 0 failed" $(ERRMGR_BUILD)/run_$$seed.log || status=1; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	cat $(ERRMGR_BUILD)/run_*.log | awk '/^test-errmgr: / { p += $$2; f += $$4 } \
	  END { printf "test-errmgr: %d passed, %d failed\n", p, f; exit (f > 0) }' || status=1; \
	exit $$status

# Lint the unit alone and at two hosts and two subchannels
lint-errmgr:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) $(ERRMGR_SRCS) --top-module hf_err_mgr
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) $(ERRMGR_SRCS) $(ERRMGR_LINT_TOP) \
	  --top-module hf_err_mgr_lint_top
	$(SLANG) -q $(ERRMGR_SRCS) --top hf_err_mgr
	$(SLANG) -q $(ERRMGR_SRCS) $(ERRMGR_LINT_TOP) --top hf_err_mgr_lint_top

# Elaborate the unit alone in Yosys and reject latches and structural faults
elab-errmgr:
	@mkdir -p $(ERRMGR_BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(ERRMGR_BUILD)/elab.log -p "read_slang -DSYNTHESIS --top hf_err_mgr \
	  $(ERRMGR_SRCS); hierarchy -check -top hf_err_mgr; proc; opt_clean; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"
	@echo "elab: hf_err_mgr clean"

TEST_TARGETS += test-errmgr
