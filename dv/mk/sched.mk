# Subchannel scheduler unit test

SCHED_F := rtl/subch/sched.f
SCHED_BUILD := $(BUILD)/sched
SCHED_SMALL_BUILD := $(BUILD)/sched_small
SCHED_ENC_SV := rtl/subch/hf_ecc_tables_pkg.sv rtl/subch/hf_ecc_enc.sv
SCHED_TB := dv/unit/sched/hf_sched_tb_pkg.sv dv/unit/sched/tb_hf_sched.sv
SCHED_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) $(SCHED_ENC_SV) $(shell cat $(SCHED_F))
SCHED_COVER := dv/cover/hf_cover_sched.sv dv/cover/hf_cover_sched_ctx.sv \
               dv/cover/hf_cover_bind_sched.sv
# Build the models without optimization, because the runs are short and every mutant of the
# unit rebuilds them. The cover properties of the scheduler are counted, so a run shows which
# it reached.
SCHED_VFLAGS := --binary --timing --assert -Wall -j $(JOBS) --x-assign unique --x-initial unique \
                --coverage-user -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
SCHED_RUN_FLAGS := +verilator+seed+3 +verilator+rand+reset+2
# The small build indexes its short tables with the full context IDs, which Verilator warns
# about in the design and the testbench, so only errors stop it
SCHED_SMALL_VFLAGS := $(SCHED_VFLAGS) -Wno-fatal +define+HF_SCHED_SMALL
# Cover points of the context share that each run must reach
SCHED_COVER_POINTS := share_refuses kept_context_taken pending_freed_by_limits closed_refused \
                      owed_full_kept_free

$(SCHED_BUILD)/Vtb_hf_sched: $(SCHED_SRCS) $(SCHED_TB) $(SCHED_COVER) $(SCHED_F) \
                             dv/unit/sched/hf_sched_lint.vlt
	@echo "sched: building testbench"
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR) $(SCHED_VFLAGS) --Mdir $(SCHED_BUILD) --top-module tb_hf_sched -o Vtb_hf_sched \
	  dv/unit/sched/hf_sched_lint.vlt $(SCHED_SRCS) $(SCHED_COVER) $(SCHED_TB) \
	  > $(SCHED_BUILD)/build.log 2>&1 || { tail -40 $(SCHED_BUILD)/build.log; exit 1; }

$(SCHED_SMALL_BUILD)/Vtb_hf_sched: $(SCHED_SRCS) $(SCHED_TB) $(SCHED_COVER) $(SCHED_F) \
                                   dv/unit/sched/hf_sched_lint.vlt
	@echo "sched: building the small testbench"
	@mkdir -p $(SCHED_SMALL_BUILD)
	$(VERILATOR) $(SCHED_SMALL_VFLAGS) --Mdir $(SCHED_SMALL_BUILD) --top-module tb_hf_sched \
	  -o Vtb_hf_sched dv/unit/sched/hf_sched_lint.vlt $(SCHED_SRCS) $(SCHED_COVER) $(SCHED_TB) \
	  > $(SCHED_SMALL_BUILD)/build.log 2>&1 || { tail -40 $(SCHED_SMALL_BUILD)/build.log; exit 1; }

# Run one build, then count its cover points from the coverage data
define SCHED_RUN
	@echo "sched: running the $(2) build"
	@rm -f $(1)/coverage.dat
	@$(1)/Vtb_hf_sched $(SCHED_RUN_FLAGS) +verilator+coverage+file+$(1)/coverage.dat \
	  > $(1)/run.log 2>&1; \
	  rc=$$?; \
	  grep -E "^sched" $(1)/run.log; \
	  if [ $$rc -ne 0 ]; then echo "sched: exited with status $$rc"; tail -20 $(1)/run.log; exit 1; fi
	@test -s $(1)/coverage.dat || { echo "sched: the $(2) build wrote no coverage data"; exit 1; }
	@awk -v points="$(SCHED_COVER_POINTS)" -v build="$(2)" ' \
	  BEGIN { count = split(points, names, " "); for (i = 1; i <= count; i++) hits[names[i]] = 0 } \
	  /^C / { label = ""; \
	          fields = split($$0, parts, "\001"); \
	          for (i = 1; i <= fields; i++) if (substr(parts[i], 1, 2) == "o\002") label = substr(parts[i], 3); \
	          if (label in hits) hits[label] += $$NF } \
	  END { missed = 0; \
	        for (i = 1; i <= count; i++) { \
	          printf "sched: %s build cover point %s hit %d times\n", build, names[i], hits[names[i]]; \
	          if (hits[names[i]] == 0) missed++ } \
	        if (missed) { printf "sched: %d cover points missed in the %s build\n", missed, build; exit 1 } }' \
	  $(1)/coverage.dat
endef

.PHONY: test-sched lint-sched
test-sched: $(SCHED_BUILD)/Vtb_hf_sched $(SCHED_SMALL_BUILD)/Vtb_hf_sched
	$(call SCHED_RUN,$(SCHED_BUILD),default)
	$(call SCHED_RUN,$(SCHED_SMALL_BUILD),small)

# Lint the default build and the two-host build
lint-sched:
	$(VERILATOR) --lint-only -Wall dv/unit/sched/hf_sched_lint.vlt $(SCHED_SRCS) --top-module hf_sched
	$(VERILATOR) --lint-only -Wall dv/unit/sched/hf_sched_lint.vlt $(SCHED_SRCS) \
	  dv/unit/sched/hf_sched_lint_top.sv --top-module hf_sched_lint_top
	$(SLANG) -q $(SCHED_SRCS) --top hf_sched
	$(SLANG) -q $(SCHED_SRCS) dv/unit/sched/hf_sched_lint_top.sv --top hf_sched_lint_top

TEST_TARGETS += test-sched

# Subchannel slice with background sequences
SUBCH_BUILD := $(BUILD)/subch
SUBCH_SRCS := rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) rtl/subch/hf_ecc_tables_pkg.sv \
              rtl/subch/hf_ecc_enc.sv rtl/subch/hf_ecc_check.sv $(shell cat $(SCHED_F)) \
              $(shell cat rtl/subch/retpath.f) rtl/subch/hf_subch.sv
SUBCH_TB := dv/unit/sched/hf_sched_tb_pkg.sv dv/unit/sched/tb_hf_subch.sv
# Design warnings are reported by make lint, so only errors stop this build
SUBCH_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                -j $(JOBS) --x-assign unique --x-initial unique \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
SUBCH_RUN_FLAGS := +verilator+seed+5 +verilator+rand+reset+2

$(SUBCH_BUILD)/Vtb_hf_subch: $(SUBCH_SRCS) $(SUBCH_TB) dv/unit/sched/hf_sched_lint.vlt
	@echo "subch: building testbench"
	@mkdir -p $(SUBCH_BUILD)
	$(VERILATOR) $(SUBCH_VFLAGS) --Mdir $(SUBCH_BUILD) --top-module tb_hf_subch -o Vtb_hf_subch \
	  dv/unit/sched/hf_sched_lint.vlt $(SUBCH_SRCS) $(SUBCH_TB) > $(SUBCH_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SUBCH_BUILD)/build.log; exit 1; }

.PHONY: test-subch
test-subch: $(SUBCH_BUILD)/Vtb_hf_subch
	@echo "subch: running"
	@$(SUBCH_BUILD)/Vtb_hf_subch $(SUBCH_RUN_FLAGS) > $(SUBCH_BUILD)/run.log 2>&1; \
	  rc=$$?; \
	  grep -E "^subch" $(SUBCH_BUILD)/run.log; \
	  grep -q -E "^subch: [1-9][0-9]* passed, 0 failed" $(SUBCH_BUILD)/run.log || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "subch: exited with status $$rc"; tail -20 $(SUBCH_BUILD)/run.log; exit 1; fi

TEST_TARGETS += test-subch
