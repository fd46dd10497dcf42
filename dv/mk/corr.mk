# Corrector unit test

PRIM_F ?= rtl/prim/hf_prim.f
CORR_BUILD := $(BUILD)/corr
CORR_RTL := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) rtl/subch/hf_ecc_tables_pkg.sv \
            $(wildcard rtl/subch/hf_corr_pkg.sv) \
            $(filter-out rtl/subch/hf_corr_pkg.sv,$(sort $(wildcard rtl/subch/hf_corr*.sv)))
CORR_TB := dv/unit/corrector/tb_hf_corrector.sv
CORR_C := dv/model/hf_rs.c dv/unit/corrector/corr_dpi.c
CORR_VECTORS := dv/tests/cases/corr_vectors.txt
CORR_SHARDS := main rate_normal rate_erasure
# Select shards by name, for example CORR_RUNS=main, to run only those
CORR_RUNS ?= $(CORR_SHARDS)
CORR_SEED := 5
# Design warnings are reported by make lint, so only errors stop this build. Unused items of the
# shared package are waived, because it serves every unit.
CORR_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
               --x-assign unique --x-initial unique -j $(JOBS) -CFLAGS -I$(CURDIR)/dv/model \
               -CFLAGS -O2 -LDFLAGS -lm -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

TEST_TARGETS += test-corr

.PHONY: test-corr $(addprefix test-corr-,$(CORR_SHARDS))

$(CORR_BUILD)/Vtb: $(CORR_RTL) $(CORR_TB) $(CORR_C) dv/model/hf_rs.h dv/mk/corr.mk
	@echo "corr: building testbench"
	@mkdir -p $(@D)
	$(VERILATOR) $(CORR_VFLAGS) --Mdir $(@D) -o Vtb --top-module tb_hf_corrector \
	  $(CORR_RTL) $(CORR_TB) $(addprefix $(CURDIR)/,$(CORR_C)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# Run one shard and pass only when its summary line shows no failure
$(addprefix test-corr-,$(CORR_SHARDS)): test-corr-%: $(CORR_BUILD)/Vtb $(CORR_VECTORS)
	@echo "corr: running $*"
	@$(CORR_BUILD)/Vtb +phases=$* +seed=$(CORR_SEED) +vectors=$(CORR_VECTORS) \
	  +verilator+seed+$(CORR_SEED) +verilator+rand+reset+2 > $(CORR_BUILD)/$*.log 2>&1; \
	  rc=$$?; \
	  grep -v -E "^\[" $(CORR_BUILD)/$*.log; \
	  grep -q -E "^corr_$*: [1-9][0-9]* passed, 0 failed" $(CORR_BUILD)/$*.log || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "corr: $* failed, see $(CORR_BUILD)/$*.log"; exit 1; fi

# The shards are independent, so run them side by side, or one after another under FAIL_FAST
test-corr: $(CORR_BUILD)/Vtb
	+$(MAKE) --no-print-directory $(if $(FAIL_FAST),-j1,-j3) $(addprefix test-corr-,$(CORR_RUNS))
