# Primitive unit tests

PRIM_F := rtl/prim/hf_prim.f
PRIM_BUILD := $(BUILD)/prim
PRIM_TESTS := prim_fifo prim_arb prim_ffs prim_ram prim_gf
PRIM_SRCS := $(shell cat $(PRIM_F))
PRIM_VFLAGS := --binary --timing --assert -Wall -j $(JOBS) --x-assign unique --x-initial unique
# Build the models without optimization because every run is short
PRIM_VFLAGS += -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
PRIM_RUN_FLAGS := +verilator+seed+1 +verilator+rand+reset+2
# Select tests by name, for example PRIM_RUNS=prim_fifo, to build and run only those
PRIM_RUNS ?= $(PRIM_TESTS)

define PRIM_TEST_RULE
$(PRIM_BUILD)/$(1)/V$(1)_tb: $(PRIM_SRCS) $(wildcard dv/unit/prim/$(1)_*.sv) $(PRIM_F)
	@echo "prim: building $(1)"
	@mkdir -p $(PRIM_BUILD)/$(1)
	$(VERILATOR) $(PRIM_VFLAGS) --Mdir $(PRIM_BUILD)/$(1) --top-module $(1)_tb -o V$(1)_tb \
	  -f $(PRIM_F) $(wildcard dv/unit/prim/$(1)_*.sv) > $(PRIM_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(PRIM_BUILD)/$(1)/build.log; exit 1; }
endef

$(foreach test,$(PRIM_TESTS),$(eval $(call PRIM_TEST_RULE,$(test))))

.PHONY: test-prim
test-prim: $(foreach test,$(PRIM_RUNS),$(PRIM_BUILD)/$(test)/V$(test)_tb)
	@status=0; \
	for test in $(PRIM_RUNS); do \
	  echo "prim: running $$test"; \
	  $(PRIM_BUILD)/$$test/V$${test}_tb $(PRIM_RUN_FLAGS) > $(PRIM_BUILD)/$$test/run.log 2>&1; \
	  rc=$$?; \
	  grep -E "^prim_" $(PRIM_BUILD)/$$test/run.log; \
	  if [ $$rc -ne 0 ]; then \
	    echo "prim: $$test exited with status $$rc"; \
	    tail -20 $(PRIM_BUILD)/$$test/run.log; \
	    status=1; \
	  fi; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	exit $$status

TEST_TARGETS += test-prim
