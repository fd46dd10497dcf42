# Sparing engine unit test

PRIM_F ?= rtl/prim/hf_prim.f

SPARING_BUILD := $(BUILD)/sparing
SPARING_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) rtl/core/hf_sparing.sv
SPARING_TB := dv/unit/sparing/tb_hf_sparing.sv
SPARING_SEEDS := 1 2 3
SPARING_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) --x-assign unique \
                  --x-initial unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(SPARING_BUILD)/Vtb_hf_sparing: $(SPARING_SRCS) $(SPARING_TB) dv/mk/sparing.mk
	@echo "sparing: building testbench"
	@mkdir -p $(SPARING_BUILD)
	@$(VERILATOR) $(SPARING_VFLAGS) --Mdir $(SPARING_BUILD) --top-module tb_hf_sparing \
	  -o Vtb_hf_sparing $(SPARING_SRCS) $(SPARING_TB) > $(SPARING_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SPARING_BUILD)/build.log; exit 1; }

# Run every seed, then add up the results of all seeds
.PHONY: test-sparing
test-sparing: $(SPARING_BUILD)/Vtb_hf_sparing
	@status=0; \
	for seed in $(SPARING_SEEDS); do \
	  echo "sparing: running seed $$seed"; \
	  $(SPARING_BUILD)/Vtb_hf_sparing +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(SPARING_BUILD)/run_$$seed.log 2>&1 || status=1; \
	  grep -E "^\[.*\] .*(lines in|rate)|FAIL|^test-sparing|%Error" $(SPARING_BUILD)/run_$$seed.log; \
	  grep -q "^test-sparing: " $(SPARING_BUILD)/run_$$seed.log || { echo "sparing: seed $$seed gave no result"; status=1; }; \
	  grep -q "^test-sparing: [0-9]* passed, 0 failed" $(SPARING_BUILD)/run_$$seed.log || status=1; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	cat $(SPARING_BUILD)/run_*.log | awk '/^test-sparing: / { p += $$2; f += $$4 } \
	  END { printf "test-sparing: %d passed, %d failed\n", p, f; exit (f > 0) }' || status=1; \
	exit $$status

TEST_TARGETS += test-sparing
