# Coverage of the top-level tests on the default and minimal builds

COVER_DIR := $(BUILD)/cover
COVER_EXCLUSIONS := dv/cover/exclusions.txt
COVER_MISSES := dv/cover/known_misses.txt
COVER_PLAN := doc/verification.rst
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage

# Merge the data that make test-top wrote and check it, without building anything
coverage:
	@mkdir -p $(COVER_DIR)
	$(PYTHON) scripts/coverage_report.py --build default $(TOP_DIR) --build minimal $(TOP_MIN_DIR) \
	  --known $(TOP_KNOWN) --exclusions $(COVER_EXCLUSIONS) --misses $(COVER_MISSES) --plan $(COVER_PLAN) \
	  --out $(COVER_DIR) --tool $(VERILATOR_COVERAGE) | tee $(COVER_DIR).log
