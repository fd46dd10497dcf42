# Scrubber unit test

PRIM_F ?= rtl/prim/hf_prim.f

SCRUB_BUILD := $(BUILD)/scrub
SCRUB_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) rtl/core/hf_scrubber.sv
SCRUB_TB := dv/unit/scrub/tb_hf_scrubber.sv
SCRUB_SEEDS := 1 2 3
# Select seeds, for example SCRUB_RUNS=2, to run only those
SCRUB_RUNS ?= $(SCRUB_SEEDS)
SCRUB_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) --x-assign unique \
                --x-initial unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(SCRUB_BUILD)/Vtb_hf_scrubber: $(SCRUB_SRCS) $(SCRUB_TB) dv/mk/scrub.mk
	@echo "scrub: building testbench"
	@mkdir -p $(SCRUB_BUILD)
	@$(VERILATOR) $(SCRUB_VFLAGS) --Mdir $(SCRUB_BUILD) --top-module tb_hf_scrubber \
	  -o Vtb_hf_scrubber $(SCRUB_SRCS) $(SCRUB_TB) > $(SCRUB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SCRUB_BUILD)/build.log; exit 1; }

# Run every seed, then add up the results of all seeds
.PHONY: test-scrub
test-scrub: $(SCRUB_BUILD)/Vtb_hf_scrubber
	@status=0; \
	rm -f $(SCRUB_BUILD)/run_*.log; \
	for seed in $(SCRUB_RUNS); do \
	  echo "scrub: running seed $$seed"; \
	  $(SCRUB_BUILD)/Vtb_hf_scrubber +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(SCRUB_BUILD)/run_$$seed.log 2>&1 || status=1; \
	  grep -E "^\[.*\] .*(reads|dropped)|FAIL|^test-scrub|%Error" $(SCRUB_BUILD)/run_$$seed.log; \
	  grep -q "^test-scrub: " $(SCRUB_BUILD)/run_$$seed.log || { echo "scrub: seed $$seed gave no result"; status=1; }; \
	  grep -q "^test-scrub: [0-9]* passed, 0 failed" $(SCRUB_BUILD)/run_$$seed.log || status=1; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	cat $(SCRUB_BUILD)/run_*.log | awk '/^test-scrub: / { p += $$2; f += $$4 } \
	  END { printf "test-scrub: %d passed, %d failed\n", p, f; exit (f > 0) }' || status=1; \
	exit $$status

TEST_TARGETS += test-scrub
