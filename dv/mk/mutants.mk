# RTL mutant runs

# Units whose mutants run in CI, comma separated
MUTANT_CI_UNITS := prim,ecc,host,tracker,sched,retpath,errmgr,corr,regs,extent,scrub,sparing,subch

MUTANT_JOBS ?= 4
MUTANT_BUILD_JOBS ?= 2
MUTANT_PROOF_JOBS ?= $(MUTANT_BUILD_JOBS)
# make ci skips the baselines and reuses the unit test binaries of its own tree, because its
# mutant stage starts only after those unit tests have passed
MUTANT_CI_BASELINE ?=
MUTANT_FLAGS := --build $(abspath $(BUILD))/mutants run --jobs $(MUTANT_JOBS) \
                --build-jobs $(MUTANT_BUILD_JOBS) --proof-jobs $(MUTANT_PROOF_JOBS)

.PHONY: mutants mutants-ci

mutants:
	$(PYTHON) scripts/mutants.py $(MUTANT_FLAGS)

mutants-ci:
	$(PYTHON) scripts/mutants.py $(MUTANT_FLAGS) --units $(MUTANT_CI_UNITS) $(MUTANT_CI_BASELINE)
