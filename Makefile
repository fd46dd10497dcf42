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
TOP := hf_pmc_top
LINT_VLT := rtl/lint/hf_lint.vlt

TEST_TARGETS :=

include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all ci lint lint-default lint-minimal elab elab-default elab-minimal test

all: lint elab test

ci: lint elab test mutants-ci

# Lint both shipped builds with Verilator and slang
lint: lint-default lint-minimal

lint-default:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_VLT) -f $(RTL_F)
	$(SLANG) --top $(TOP) -f $(RTL_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_default.log

lint-minimal:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) +define+HF_BUILD_MINIMAL $(LINT_VLT) -f $(RTL_F)
	$(SLANG) --top $(TOP) -DHF_BUILD_MINIMAL -f $(RTL_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_minimal.log

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab: elab-default elab-minimal

elab-default:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/default.log -c syn/elab.tcl -- default

elab-minimal:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/minimal.log -c syn/elab.tcl -- minimal

test: $(TEST_TARGETS)
