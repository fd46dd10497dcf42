# Sparing engine unit test

PRIM_F ?= rtl/prim/hf_prim.f

SPARING_BUILD := $(BUILD)/sparing
SPARING_WIDE_BUILD := $(BUILD)/sparing_wide
SPARING_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) rtl/core/hf_sparing.sv
SPARING_TB := dv/unit/sparing/tb_hf_sparing.sv
SPARING_SEEDS := 1 2 3
SPARING_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) --x-assign unique \
                  --x-initial unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The wide build gives the engine 16 lines in flight and a background reserve of 16 contexts
SPARING_WIDE := 16
# Select runs as build:seed, for example SPARING_RUNS=wide:2, to build and run only those
SPARING_RUNS ?= $(foreach build,default wide,$(addprefix $(build):,$(SPARING_SEEDS)))
SPARING_DIR_default := $(SPARING_BUILD)
SPARING_DIR_wide := $(SPARING_WIDE_BUILD)
SPARING_RUN_DIRS := $(sort $(foreach run,$(SPARING_RUNS),$(SPARING_DIR_$(firstword $(subst :, ,$(run))))))

$(SPARING_BUILD)/Vtb_hf_sparing: $(SPARING_SRCS) $(SPARING_TB) dv/mk/sparing.mk
	@echo "sparing: building testbench"
	@mkdir -p $(SPARING_BUILD)
	@$(VERILATOR) $(SPARING_VFLAGS) --Mdir $(SPARING_BUILD) --top-module tb_hf_sparing \
	  -o Vtb_hf_sparing $(SPARING_SRCS) $(SPARING_TB) > $(SPARING_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SPARING_BUILD)/build.log; exit 1; }

$(SPARING_WIDE_BUILD)/Vtb_hf_sparing: $(SPARING_SRCS) $(SPARING_TB) dv/mk/sparing.mk
	@echo "sparing: building testbench with $(SPARING_WIDE) lines in flight"
	@mkdir -p $(SPARING_WIDE_BUILD)
	@$(VERILATOR) $(SPARING_VFLAGS) --Mdir $(SPARING_WIDE_BUILD) --top-module tb_hf_sparing \
	  -GWindow=$(SPARING_WIDE) -o Vtb_hf_sparing $(SPARING_SRCS) $(SPARING_TB) \
	  > $(SPARING_WIDE_BUILD)/build.log 2>&1 || { tail -40 $(SPARING_WIDE_BUILD)/build.log; exit 1; }

# Run every seed on both builds, then add up the results of all runs
.PHONY: test-sparing
test-sparing: $(addsuffix /Vtb_hf_sparing,$(SPARING_RUN_DIRS))
	@status=0; \
	rm -f $(SPARING_BUILD)/run_*.log $(SPARING_WIDE_BUILD)/run_*.log; \
	for run in $(SPARING_RUNS); do \
	  build=$${run%%:*}; \
	  seed=$${run#*:}; \
	  if [ $$build = wide ]; then dir=$(SPARING_WIDE_BUILD); else dir=$(SPARING_BUILD); fi; \
	  echo "sparing: running seed $$seed of $$dir"; \
	  $$dir/Vtb_hf_sparing +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $$dir/run_$$seed.log 2>&1 || status=1; \
	  grep -E "^\[.*\] .*(lines in|rate|stopped at|cases)|without progress|FAIL|^test-sparing|%Error" $$dir/run_$$seed.log; \
	  grep -q "^test-sparing: " $$dir/run_$$seed.log || { echo "sparing: seed $$seed gave no result"; status=1; }; \
	  grep -q "^test-sparing: [0-9]* passed, 0 failed" $$dir/run_$$seed.log || status=1; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	cat $$(ls $(SPARING_BUILD)/run_*.log $(SPARING_WIDE_BUILD)/run_*.log 2>/dev/null) /dev/null \
	  | awk '/^test-sparing: / { p += $$2; f += $$4 } \
	  END { printf "test-sparing: %d passed, %d failed\n", p, f; exit (f > 0 || p == 0) }' || status=1; \
	exit $$status

TEST_TARGETS += test-sparing
