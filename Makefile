# Hoarfrost-PMC build and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= 4

RTL_F := rtl/hf_pmc.f
CRYPTO_F := rtl/crypto/crypto.f
KEYS_F := rtl/crypto/keys.f
TOP := hf_pmc_top
LINT_VLT := rtl/lint/hf_lint.vlt

TEST_TARGETS :=

# Warn about an older Verilator on PATH, such as the one Debian ships, because it stops on
# the RTL's assertion sequences with UNSUPPORTED errors that look like design faults. A
# Verilator named by the caller is not asked, because the mutant runner's wrapper records
# every call.
VERILATOR_MIN := 5.052
ifeq ($(MAKELEVEL)$(origin VERILATOR),0file)
VERILATOR_VERSION := $(shell $(VERILATOR) --version 2>/dev/null | awk '{ print $$2 }')
ifneq ($(VERILATOR_VERSION),)
ifneq ($(firstword $(shell printf '%s\n' $(VERILATOR_MIN) $(VERILATOR_VERSION) | sort -V)),$(VERILATOR_MIN))
$(warning Verilator $(VERILATOR_VERSION) is on PATH, and the lint and testbenches need $(VERILATOR_MIN) or later)
endif
endif
endif

# Keep all as the default goal, because the included unit files define targets first
.DEFAULT_GOAL := all

# A unit test target stops at its first failing test or seed when this is set. The mutant
# runner sets it, because one failure already kills a mutant.
FAIL_FAST ?=

include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all ci ci-stages lint lint-default lint-minimal lint-crypto elab elab-default elab-minimal \
        elab-crypto test

all: lint elab test

# CI runs every stage side by side under one job server of CI_JOBS slots. Verilator, the
# mutant runner and the top-level test runner take their slots from it, so a two-core
# machine runs two compiles at a time, however many stages are open.
CI_JOBS ?= $(shell nproc)
CI_LOG := $(BUILD)/ci
CI_TESTS := $(filter-out test-top,$(TEST_TARGETS)) test-top-default test-top-minimal
CI_FIRST := test-top-default test-top-minimal
CI_STAGES := $(CI_FIRST) formal $(filter-out $(CI_FIRST),$(CI_TESTS)) mutants-ci lint-default \
             lint-minimal lint-crypto elab-default elab-minimal elab-crypto coverage

# Reuse object files across testbench and mutant builds when ccache is installed
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
ifneq ($(OBJCACHE),)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := true
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

ci:
	@rm -rf $(CI_LOG) $(BUILD)/mutants/results.tsv
	@mkdir -p $(CI_LOG)
	@echo "ci: $(CI_JOBS) job slots, object cache: $(or $(OBJCACHE),none)"
	@start=$$(date +%s); status=0; \
	CI_START=$$start $(MAKE) --no-print-directory -k -j $(CI_JOBS) JOBS=2 TOP_RUN_JOBS=$(CI_JOBS) \
	  MUTANT_JOBS=$(CI_JOBS) MUTANT_CI_BASELINE="--no-baseline --unit-builds $(abspath $(BUILD))" \
	  ci-stages || status=1; \
	echo "ci: stage times"; \
	touch $(CI_LOG)/times.txt; \
	sort -k2 -n -r $(CI_LOG)/times.txt | \
	  awk '{ cpu += $$4; printf "  %-20s %6d s  processor %6d s  %s\n", $$1, $$2, $$4, $$3 } \
	       END { printf "  processor time of all stages: %d s\n", cpu }'; \
	for stage in $(CI_STAGES); do \
	  grep -q "^$$stage " $(CI_LOG)/times.txt || { echo "ci: stage $$stage did not run"; status=1; }; \
	done; \
	grep -q " failed " $(CI_LOG)/times.txt && status=1; \
	errors=$$(awk -F'\t' 'NR > 1 && $$7 == "error" { printf " %s", $$1 }' \
	  $(BUILD)/mutants/results.tsv 2>/dev/null); \
	[ -z "$$errors" ] || { echo "ci: mutant rows that could not finish:$$errors"; status=1; }; \
	echo "ci: total $$(($$(date +%s) - start)) s on $(CI_JOBS) job slots"; \
	[ $$status -eq 0 ] && echo "ci: passed" || echo "ci: FAILED"; \
	exit $$status

# Mutant baselines reuse the unit testbench objects, so they start after the unit tests
ci-stages: $(addprefix ci-stage-,$(CI_STAGES))

ci-stage-mutants-ci: $(addprefix ci-stage-,$(filter-out $(CI_FIRST) test-rs,$(CI_TESTS)))

# Coverage reads the data files of the top-level tests
ci-stage-coverage: $(addprefix ci-stage-,$(CI_FIRST))

ci-stage-%:
	+@scripts/ci_stage.sh $* $(CI_LOG) $(MAKE) --no-print-directory $*

# Lint both shipped builds, the AES pipelines and the XTS units with Verilator and slang
lint: lint-default lint-minimal lint-crypto

lint-default:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_VLT) -f $(RTL_F)
	$(SLANG) --top $(TOP) -f $(RTL_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_default.log

lint-minimal:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) +define+HF_BUILD_MINIMAL $(LINT_VLT) -f $(RTL_F)
	$(SLANG) --top $(TOP) -DHF_BUILD_MINIMAL -f $(RTL_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_minimal.log

# The AES pipelines, the XTS units and the key units are not instantiated in the block yet, so they are
# linted as tops of their own
CRYPTO_TOPS := hf_aes_enc hf_aes_dec hf_xts_tweak hf_xts_enc

lint-crypto:
	@mkdir -p $(BUILD)/lint
	for top in $(CRYPTO_TOPS); do \
	  $(VERILATOR) --lint-only -Wall --top-module $$top $(LINT_VLT) -f $(CRYPTO_F) || exit 1; \
	done
	$(SLANG) $(addprefix --top ,$(CRYPTO_TOPS)) -f $(CRYPTO_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_crypto.log
	$(VERILATOR) --lint-only -Wall --top-module hf_key_store $(LINT_VLT) -f $(KEYS_F)
	$(VERILATOR) --lint-only -Wall --top-module hf_key_mgr $(LINT_VLT) -f $(KEYS_F)
	$(SLANG) --top hf_key_store --top hf_key_mgr -f $(KEYS_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_keys.log

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab: elab-default elab-minimal elab-crypto

elab-default:
	@mkdir -p $(BUILD)/elab
	@echo "elab: elaborating the default build, about 2 minutes and 4 GB"
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/default.log -c syn/elab.tcl -- default
	@grep -h "^elab: " $(BUILD)/elab/default.log

elab-minimal:
	@mkdir -p $(BUILD)/elab
	@echo "elab: elaborating the minimal build, about 2 minutes and 4 GB"
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/minimal.log -c syn/elab.tcl -- minimal
	@grep -h "^elab: " $(BUILD)/elab/minimal.log

elab-crypto:
	@mkdir -p $(BUILD)/elab
	@echo "elab: elaborating the AES pipelines, the XTS units and the key units"
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/crypto.log -c syn/elab.tcl -- crypto
	@grep -h "^elab: " $(BUILD)/elab/crypto.log

test: $(TEST_TARGETS)
