# Unit synthesis and timing at full size, outside CI

SYNTH_BUILD := $(BUILD)/synth
SYNTH_F ?= $(RTL_F)
SYNTH_JOBS ?= 8
SYNTH_TIMEOUT ?= 2700
STA ?= sta
OPENROAD ?= openroad
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_WC_LIBS := asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120

# Read the unit table, one line per unit
SYNTH_TABLE := syn/units.txt
SYNTH_ROWS := $(shell awk '!/^\#/ && NF == 3 { print $$1 ":" $$2 ":" $$3 }' $(SYNTH_TABLE))
SYNTH_UNITS := $(foreach row,$(SYNTH_ROWS),$(word 1,$(subst :, ,$(row))))
SYNTH_FULL_COUNTS := $(foreach row,$(filter-out %:0:flat %:0:hier,$(SYNTH_ROWS)), \
  $(word 1,$(subst :, ,$(row)))=$(word 2,$(subst :, ,$(row))))
$(foreach row,$(SYNTH_ROWS),$(eval SYNTH_MODE_$(word 1,$(subst :, ,$(row))) := \
  $(word 3,$(subst :, ,$(row)))))
SYNTH_TOPS := hf_pmc_pnr_top
PNR_TOP_SOURCES := syn/pnr/hf_pnr_pkg.sv syn/pnr/hf_pmc_pnr_top.sv
SYNTH_DEPS := $(wildcard $(shell cat $(SYNTH_F))) $(SYNTH_F) syn/synth_unit.tcl syn/sta_unit.tcl \
  $(SYNTH_TABLE) $(SYNTH_BUILD)/lib/done

# Units that the block does not instantiate yet read their own file list
SYNTH_F_hf_aes_enc_stage := $(CRYPTO_F)
SYNTH_F_hf_aes_dec_stage := $(CRYPTO_F)
SYNTH_F_hf_aes_enc := $(CRYPTO_F)
SYNTH_F_hf_aes_dec := $(CRYPTO_F)
SYNTH_F_hf_xts_tweak := $(CRYPTO_F)
SYNTH_F_hf_xts_enc := $(CRYPTO_F)
$(foreach unit,hf_aes_enc_stage hf_aes_dec_stage hf_aes_enc hf_aes_dec hf_xts_tweak hf_xts_enc, \
  $(SYNTH_BUILD)/$(unit)/status): \
  $(shell cat $(CRYPTO_F)) $(CRYPTO_F)
SYNTH_F_hf_key_store := $(KEYS_F)
SYNTH_F_hf_key_mgr := $(KEYS_F)
$(foreach unit,hf_key_store hf_key_mgr,$(SYNTH_BUILD)/$(unit)/status): $(shell cat $(KEYS_F)) $(KEYS_F)

# Unpack the WC corner libraries once
$(SYNTH_BUILD)/lib/done:
	@test -d "$(ASAP7_LIB_DIR)" || \
	  { echo "synth: FAILED, no ASAP7 libraries in $(ASAP7_LIB_DIR), set FLOW_HOME to the flow folder of the OpenROAD flow scripts"; exit 1; }
	@echo "synth: unpacking WC libraries"
	@mkdir -p $(@D)
	@for lib in $(SYNTH_WC_LIBS); do \
	  gunzip -c $(ASAP7_LIB_DIR)/$$lib.lib.gz > $(@D)/$$lib.lib || exit 1; \
	done
	@cp $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(@D)/
	@touch $@

# Synthesize and time one unit, and record a failure instead of stopping
define SYNTH_RUN
	@echo "synth: $(1) ($(2))"
	@mkdir -p $(@D)
	@rm -f $(@D)/netlist.v $(@D)/stat.json $(@D)/sta.txt $(@D)/memories.txt
	@TMPDIR=/tmp timeout $(SYNTH_TIMEOUT) $(YOSYS) -q -l $(@D)/synth.log -c syn/synth_unit.tcl -- \
	  $(1) $(@D) $(SYNTH_BUILD)/lib $(2) $(or $(SYNTH_F_$(1)),$(SYNTH_F)) $(3) > /dev/null 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 124 ]; then \
	  echo "FAILED synthesis timeout" > $@; \
	elif [ $$rc -ne 0 ] && grep -qE ":[0-9]+:[0-9]+: error:" $(@D)/synth.log; then \
	  echo "FAILED elaboration" > $@; \
	elif [ $$rc -ne 0 ]; then \
	  echo "FAILED synthesis" > $@; \
	elif ! STA_TOP=$(1) STA_DIR=$(@D) STA_LIB_DIR=$(SYNTH_BUILD)/lib \
	    timeout 900 $(STA) -no_init -exit syn/sta_unit.tcl > $(@D)/sta.log 2>&1 \
	    || ! grep -q "^slack" $(@D)/sta.txt; then \
	  echo "FAILED timing" > $@; \
	else \
	  echo ok > $@; \
	fi
	@echo "synth: $(1) $$(cat $@)"
endef

# Keep each unit's status, which the report reads, although only the
# buffered timing names it
.PRECIOUS: $(SYNTH_BUILD)/%/status

$(SYNTH_BUILD)/%/status: $(SYNTH_DEPS)
	$(call SYNTH_RUN,$*,$(or $(SYNTH_MODE_$*),flat),)

# Time again after buffering high fanout nets, which synthesis leaves alone
$(SYNTH_BUILD)/%/buffered: $(SYNTH_BUILD)/%/status syn/sta_buffered.tcl
	@rm -f $(@D)/sta_buffered.txt
	@if grep -q ok $<; then \
	  echo "synth: $* buffered timing"; \
	  STA_TOP=$* STA_DIR=$(@D) STA_LIB_DIR=$(SYNTH_BUILD)/lib \
	    timeout 900 $(OPENROAD) -no_init -exit syn/sta_buffered.tcl > $(@D)/sta_buffered.log 2>&1; \
	fi
	@if grep -qs "^slack" $(@D)/sta_buffered.txt; then echo ok > $@; else echo FAILED > $@; fi

$(SYNTH_BUILD)/hf_pmc_pnr_top/status: $(SYNTH_DEPS) $(PNR_TOP_SOURCES)
	$(call SYNTH_RUN,hf_pmc_pnr_top,hier,$(PNR_TOP_SOURCES))

.PHONY: synth synth-runs
synth-runs: $(foreach unit,$(SYNTH_UNITS) $(SYNTH_TOPS),$(SYNTH_BUILD)/$(unit)/buffered)

# Retry failed units, run the rest in parallel, then print the table
synth:
	@mkdir -p $(SYNTH_BUILD)
	@for status in $(wildcard $(SYNTH_BUILD)/*/status $(SYNTH_BUILD)/*/buffered); do \
	  if grep -q FAILED $$status; then rm -f $$status; fi; \
	done
	@$(MAKE) --no-print-directory -j $(SYNTH_JOBS) synth-runs
	@$(PYTHON) syn/synth_report.py $(SYNTH_BUILD) "$(SYNTH_UNITS)" "$(SYNTH_TOPS)" "$(SYNTH_FULL_COUNTS)"

# Layout of the two-host, two-subchannel build with the OpenROAD flow, one
# listed top at a time. A top that another top places as a macro also writes
# its abstract after finish, and a top that places one stops unless that
# abstract is there.
PNR_BUILD := $(BUILD)/pnr
PNR_TOPS_FILE := syn/pnr/tops.txt
PNR_TOPS ?= $(shell awk '!/^\#/ && NF { print $$1 }' $(PNR_TOPS_FILE))
PNR_TOP ?=
PNR_TARGET ?= finish
PNR_CORES ?= 2

# Run every top even after a failure, then fail if any top did
.PHONY: pnr pnr-report
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: FAILED, no flow Makefile in '$(FLOW_HOME)', set FLOW_HOME to the flow folder of the OpenROAD flow scripts"; exit 1; }
	@for top in $(PNR_TOP); do \
	  echo " $(PNR_TOPS) " | grep -q " $$top " || \
	    { echo "pnr: FAILED, $$top is not a layout top of $(PNR_TOPS_FILE)"; exit 1; }; \
	done
	@status=0; \
	for top in $(or $(PNR_TOP),$(PNR_TOPS)); do \
	  macros=$$(awk -v top=$$top '$$1 == top { print $$7 }' $(PNR_TOPS_FILE) | tr , ' '); \
	  users=$$(awk -v top=$$top '!/^#/ && index("," $$7 ",", "," top ",") { print $$1 }' $(PNR_TOPS_FILE)); \
	  missing=""; \
	  for macro in $$macros; do \
	    for file in $$macro.lef $${macro}_WC.lib $${macro}_BC.lib; do \
	      test -f $(PNR_BUILD)/$$macro/results/asap7/$$macro/base/$$file || missing="$${missing:+$$missing }$$file"; \
	    done; \
	  done; \
	  if [ -n "$$missing" ]; then \
	    echo "pnr: $$top FAILED, it places $$macros as a macro and its abstract is missing ($$missing), run make pnr PNR_TOP=$$macros first"; \
	    status=1; \
	    continue; \
	  fi; \
	  targets="$(PNR_TARGET)"; \
	  if [ -n "$$users" ] && [ "$(PNR_TARGET)" = finish ]; then targets="finish generate_abstract"; fi; \
	  echo "pnr: $$top to $$targets in $(PNR_BUILD)/$$top"; \
	  mkdir -p $(PNR_BUILD)/$$top; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk HF_ROOT=$(CURDIR) PNR_TOP=$$top \
	      HF_PNR_BUILD=$(CURDIR)/$(PNR_BUILD) WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$$top \
	      NUM_CORES=$(PNR_CORES) $$targets \
	      > $(PNR_BUILD)/$$top/flow.log 2>&1; then \
	    echo "pnr: $$top done in $$(($$(date +%s) - start)) s"; \
	  else \
	    echo "pnr: $$top FAILED after $$(($$(date +%s) - start)) s, see $(PNR_BUILD)/$$top/flow.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

pnr-report:
	@$(PYTHON) syn/pnr_report.py $(PNR_BUILD) $(PNR_TOPS_FILE)

# Reset of the synthesized two-host, two-subchannel netlist from X in Icarus,
# with cell models written by Yosys from the WC Liberty files. The clock gates
# have no function in their Liberty view, so Yosys leaves them out of the
# models. Synthesis never uses them, and a netlist that did would not compile.
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST := $(SYNTH_BUILD)/hf_pmc_pnr_top/netlist.v
GATE_MACROS := $(wildcard rtl/prim/macros/*.sv)
IVERILOG ?= iverilog
VVP ?= vvp

# Icarus runs the nodangle functor on every netlist, and it grows faster than
# the netlist: it took 198 s of the 234 s compile of one subchannel slice, and
# the whole netlist did not finish in 25 minutes. The reset check compiles
# with a copy of Icarus's own vvp target configuration that leaves nodangle
# out. It only removes signals that nothing reads or drives, so the simulated
# logic is the same. The folder of Icarus's modules is read from its driver.
IVL_LIB ?= $(shell $(IVERILOG) -v -E -o /dev/null $(firstword $(GATE_MACROS)) 2>&1 | \
  sed -n 's|^preprocess: \(.*\)/ivlpp .*|\1|p')

$(GATE_BUILD)/ivl/vvp.conf:
	@test -f "$(IVL_LIB)/vvp.conf" || { echo "gate: FAILED, no vvp.conf of Icarus in '$(IVL_LIB)'"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@for f in $(IVL_LIB)/*; do ln -s $$f $(@D)/; done
	@rm $@ && grep -v '^functor:nodangle$$' $(IVL_LIB)/vvp.conf > $@
	@! grep -q nodangle $@

$(GATE_BUILD)/cells.v: $(SYNTH_BUILD)/lib/done
	@mkdir -p $(@D)
	@echo "gate: writing cell models from the Liberty files"
	@$(YOSYS) -q -l $(@D)/cells.log -p "read_liberty -ignore_miss_func $(wildcard $(SYNTH_BUILD)/lib/*.lib); \
	  write_verilog -noattr $@"

# Take the port widths of the top from its netlist
$(GATE_BUILD)/ports.vh: $(GATE_NETLIST)
	@mkdir -p $(@D)
	@awk '/^module hf_pmc_pnr_top\(/ { top = 1 } top && /^endmodule/ { exit } \
	  top && ($$1 == "input" || $$1 == "output") { \
	    name = $$NF; sub(/;$$/, "", name); width = 1; \
	    if ($$2 ~ /^\[/) { split(substr($$2, 2, length($$2) - 2), range, ":"); \
	      width = range[1] - range[2] + 1 } \
	    print "`define HF_GATE_W_" name " " width }' $< > $@
	@test -s $@ || { echo "gate: no ports of hf_pmc_pnr_top in $<"; exit 1; }

.PHONY: gate-xreset
gate-xreset:
	@grep -qs ok $(SYNTH_BUILD)/hf_pmc_pnr_top/status || \
	  { echo "gate-xreset: FAILED, no synthesized hf_pmc_pnr_top in $(SYNTH_BUILD), run make synth or make $(SYNTH_BUILD)/hf_pmc_pnr_top/status first"; exit 1; }
	@$(MAKE) --no-print-directory $(GATE_BUILD)/cells.v $(GATE_BUILD)/ports.vh $(GATE_BUILD)/ivl/vvp.conf
	@echo "gate-xreset: compiling $(GATE_NETLIST)"
	@$(IVERILOG) -B $(GATE_BUILD)/ivl -g2012 -o $(GATE_BUILD)/xreset.vvp -s hf_gate_xreset_tb $(GATE_BUILD)/ports.vh \
	  $(GATE_BUILD)/cells.v $(GATE_MACROS) $(GATE_NETLIST) dv/gate/hf_gate_xreset_tb.sv \
	  > $(GATE_BUILD)/compile.log 2>&1 || { tail -20 $(GATE_BUILD)/compile.log; exit 1; }
	@$(VVP) -n $(GATE_BUILD)/xreset.vvp 2>&1 | tee $(GATE_BUILD)/xreset.log
	@grep -q "^gate_xreset: [0-9]* passed, 0 failed" $(GATE_BUILD)/xreset.log

# Top-level testbench on the layout top at two hosts and two subchannels, on
# its RTL (test-top-pnr) and on its netlist (gate-test). Both run outside CI.
# This file is read before top.mk, so the dependencies are listed here and the
# recipes take the testbench's flags from top.mk when they run.
TOP_PNR_DIR := $(BUILD)/top_pnr
TOP_PNR_LIST := dv/gate/pnr_tests.txt
TOP_PNR_KNOWN := dv/gate/pnr_known_issues.txt
TOP_PNR_DEPS := $(shell cat $(RTL_F)) $(PNR_TOP_SOURCES) $(wildcard dv/tb/* dv/cover/* dv/model/*.c \
  dv/model/*.h) sw/include/hf_pmc_regs.h dv/mk/top.mk dv/mk/synth.mk

# List the RTL with the layout top after it
$(TOP_PNR_DIR)/rtl.f: $(RTL_F) $(PNR_TOP_SOURCES)
	@mkdir -p $(@D)
	@cat $(RTL_F) > $@
	@printf '%s\n' $(PNR_TOP_SOURCES) >> $@

$(TOP_PNR_DIR)/Vhf_tb_top: TOP_RTL_F = $(TOP_PNR_DIR)/rtl.f
$(TOP_PNR_DIR)/Vhf_tb_top: $(TOP_PNR_DIR)/rtl.f $(TOP_PNR_DEPS)
	$(call TOP_BUILD,layout top,+define+HF_TB_PNR)

.PHONY: test-top-pnr
test-top-pnr: $(TOP_PNR_DIR)/Vhf_tb_top
	dv/tb/run_tests.sh $< $(TOP_PNR_LIST) $(TOP_PNR_KNOWN) pnr $(TOP_RUN_JOBS) ""

# The same testbench on the synthesized netlist through a wrapper that packs
# the structs to the netlist's flat ports, running one test that the list marks
# gate. Only the packages of the RTL are read, and the testbench's hierarchical
# references are left out. Coverage is left out too, because the netlist has
# none of the bound modules.
#
# Verilator's time on cell instances grows with the square of their number in a
# module (one return buffer's 147,030 cells took 650 s, 488 s of it inlining),
# so scripts/gate_expand.py first writes every standard cell instance as the
# logic of its Liberty function and flop groups, in the netlist's own modules
# (98 s for the same return buffer). Before the test builds, Yosys proves the
# written form of every cell kind in the netlist equal to the cell model that
# the reset check uses, and the expanded fast check of subchannel 0 equal to
# the same module on those models.
GATE_TOP_DIR := $(GATE_BUILD)/top
GATE_EXPANDED := $(GATE_BUILD)/netlist_expanded.v
GATE_EQ_MODULE := hf_ecc_check$$hf_pmc_pnr_top.u_pmc.g_subch[0].u_subch.u_rdbuf.u_check

$(GATE_EXPANDED): $(GATE_NETLIST) scripts/gate_expand.py $(SYNTH_BUILD)/lib/done
	@mkdir -p $(@D)
	@echo "gate: writing the cells of $(GATE_NETLIST) as logic"
	@$(PYTHON) scripts/gate_expand.py $< $@.tmp $(wildcard $(SYNTH_BUILD)/lib/*.lib) && mv $@.tmp $@

# Cut one module out of both netlists, rename both and prove them equal
$(GATE_BUILD)/expand_equiv.ok: $(GATE_EXPANDED) $(GATE_BUILD)/cells.v
	@echo 'gate: proving the expanded $(GATE_EQ_MODULE) equal to its cells'
	@rm -f $@
	@awk -v m='\\$(GATE_EQ_MODULE)' '$$1 == "module" && $$2 == m { on = 1; $$2 = "hf_gate_eq_cells" } \
	  on { print } on && /^endmodule/ { exit }' $(GATE_NETLIST) > $(GATE_BUILD)/eq_cells.v
	@awk -v m='\\$(GATE_EQ_MODULE)' '$$1 == "module" && $$2 == m { on = 1; $$2 = "hf_gate_eq_logic" } \
	  on { print } on && /^endmodule/ { exit }' $(GATE_EXPANDED) > $(GATE_BUILD)/eq_logic.v
	@grep -q "_ASAP7_75t_R " $(GATE_BUILD)/eq_cells.v && grep -q "always @" $(GATE_BUILD)/eq_logic.v || \
	  { echo 'gate: FAILED, $(GATE_EQ_MODULE) not found in both netlists'; exit 1; }
	@$(YOSYS) -q -l $(GATE_BUILD)/expand_equiv.log -p "read_verilog $(GATE_BUILD)/cells.v \
	  $(GATE_BUILD)/eq_cells.v $(GATE_BUILD)/eq_logic.v; hierarchy -check; proc; flatten; async2sync; \
	  opt_clean; equiv_make hf_gate_eq_cells hf_gate_eq_logic hf_gate_eq; hierarchy -top hf_gate_eq; \
	  equiv_simple -seq 2; equiv_induct; equiv_status -assert" > /dev/null 2>&1 || \
	  { echo "gate: FAILED, see $(GATE_BUILD)/expand_equiv.log"; exit 1; }
	@grep -E "Of those cells [0-9]+ are proven and 0 are unproven" $(GATE_BUILD)/expand_equiv.log | \
	  sed 's/^ */gate: equivalence, /'
	@touch $@

# Prove one instance of each cell kind, written by gate_expand.py, equal to the
# kind's cell model. gate-cells always runs the proofs, and the stamp is only
# an order-only prerequisite of the build, so a rerun does not rebuild it.
GATE_KINDS_DIR := $(GATE_BUILD)/kinds

$(GATE_KINDS_DIR)/proved: $(GATE_NETLIST) $(GATE_BUILD)/cells.v scripts/gate_cells.py scripts/gate_expand.py \
    $(GATE_MACROS) $(SYNTH_BUILD)/lib/done
	@rm -f $@
	@YOSYS=$(YOSYS) $(PYTHON) scripts/gate_cells.py $(GATE_NETLIST) $(GATE_BUILD)/cells.v $(@D) \
	  $(GATE_MACROS) -- $(wildcard $(SYNTH_BUILD)/lib/*.lib)
	@touch $@

.PHONY: gate-cells
gate-cells:
	@test -s $(GATE_NETLIST) && grep -qs ok $(SYNTH_BUILD)/hf_pmc_pnr_top/status || \
	  { echo "gate-cells: FAILED, no synthesized hf_pmc_pnr_top, run make synth first"; exit 1; }
	@rm -f $(GATE_KINDS_DIR)/proved
	@$(MAKE) --no-print-directory $(GATE_KINDS_DIR)/proved

# Every test that the list marks gate runs, or the one that GATE_TEST and
# GATE_SEED name
GATE_TEST ?=
GATE_SEED ?=
GATE_RUN_JOBS ?= $(JOBS)
GATE_PKG_FILES := $(filter %_pkg.sv,$(shell cat $(RTL_F))) syn/pnr/hf_pnr_pkg.sv
GATE_TB_FILES := dv/tb/hf_tb.vlt dv/tb/hf_tb_pkg.sv dv/tb/hf_tb_host.sv \
  dv/tb/hf_tb_axi_mem.sv dv/tb/hf_tb_apb.sv dv/gate/hf_gate_pmc_pnr_top.sv dv/tb/hf_tb_top.sv
GATE_C_FILES = $(filter-out dv/cover/%,$(TOP_C_FILES))
GATE_VFLAGS = $(filter-out --coverage% -LDFLAGS -Wl$(comma)--wrap=exit,$(TOP_VFLAGS)) \
  -Werror-USERFATAL +define+HF_TB_PNR +define+HF_TB_GATE
comma := ,

$(GATE_TOP_DIR)/Vhf_tb_top: $(GATE_EXPANDED) $(GATE_BUILD)/expand_equiv.ok $(GATE_BUILD)/ports.vh \
    $(GATE_MACROS) $(GATE_PKG_FILES) $(TOP_PNR_DEPS) dv/gate/hf_gate_pmc_pnr_top.sv | $(GATE_KINDS_DIR)/proved
	@mkdir -p $(@D)
	@echo "gate-test: verilating $(GATE_EXPANDED)"
	@start=$$(date +%s); \
	$(VERILATOR) $(GATE_VFLAGS) --Mdir $(@D) $(GATE_BUILD)/ports.vh $(GATE_PKG_FILES) \
	  $(GATE_MACROS) $(GATE_EXPANDED) $(GATE_TB_FILES) $(GATE_C_FILES) \
	  > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "gate-test: verilated in $$(($$(date +%s) - start)) s"
	+@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(@D) $(TOP_CXX_FLAGS) \
	  $$(case "$$MAKEFLAGS" in *jobserver*) ;; *) echo -j$(JOBS) ;; esac) \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "gate-test: compiled in $$(($$(date +%s) - start)) s"

.PHONY: gate-test
gate-test:
	@test -s $(GATE_NETLIST) && grep -qs ok $(SYNTH_BUILD)/hf_pmc_pnr_top/status || \
	  { echo "gate-test: FAILED, no synthesized hf_pmc_pnr_top, run make synth first"; exit 1; }
	@if [ -n "$(GATE_TEST)$(GATE_SEED)" ]; then \
	  awk -v test="$(GATE_TEST)" -v seed="$(GATE_SEED)" '!/^#/ && $$1 == test && $$2 == seed { \
	    for (i = 3; i <= NF; i++) if ($$i == "gate") found = 1 } END { exit !found }' $(TOP_PNR_LIST) || \
	    { echo "gate-test: FAILED, '$(GATE_TEST)' seed '$(GATE_SEED)' is not a gate test in $(TOP_PNR_LIST)"; \
	      exit 1; }; \
	fi
	@$(MAKE) --no-print-directory gate-cells
	@$(MAKE) --no-print-directory $(GATE_TOP_DIR)/Vhf_tb_top
	@mkdir -p $(GATE_TOP_DIR)
	@if [ -n "$(GATE_TEST)" ]; then echo "$(GATE_TEST) $(GATE_SEED) gate"; else cat $(TOP_PNR_LIST); fi \
	  > $(GATE_TOP_DIR)/list.txt
	dv/tb/run_tests.sh $(GATE_TOP_DIR)/Vhf_tb_top $(GATE_TOP_DIR)/list.txt $(TOP_PNR_KNOWN) gate \
	  $(GATE_RUN_JOBS) ""

# Generic cells of every part of the full-size sum by kind, before mapping
.PHONY: synth-kinds
synth-kinds:
	@mkdir -p $(SYNTH_BUILD)/kinds
	@status=0; \
	for unit in $(foreach count,$(SYNTH_FULL_COUNTS),$(word 1,$(subst =, ,$(count)))); do \
	  echo "synth-kinds: elaborating $$unit"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(SYNTH_BUILD)/kinds/$$unit.log -c syn/cell_kinds.tcl -- \
	    $$unit $(SYNTH_BUILD)/kinds/$$unit.txt $(SYNTH_F) > /dev/null 2>&1 || status=1; \
	  $(PYTHON) syn/cell_kinds.py $$unit $(SYNTH_BUILD)/kinds/$$unit.txt || status=1; \
	done; \
	exit $$status

# Lint and elaborate the reduced top, and elaborate every layout top so that
# a wrapper that no longer matches its unit's ports is found before a run
PNR_TOP_FILES := -f $(RTL_F) $(PNR_TOP_SOURCES)
PNR_CRYPTO_FILES := $(filter-out $(shell cat $(RTL_F)),$(shell cat $(CRYPTO_F)))

.PHONY: pnr-check
pnr-check:
	@mkdir -p $(BUILD)/lint $(BUILD)/elab
	$(SLANG) --top hf_pmc_pnr_top $(PNR_TOP_FILES) -Werror 2>&1 | tee $(BUILD)/lint/slang_pnr.log
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/pnr.log -c syn/elab.tcl -- pnr
	@grep -h "^elab: " $(BUILD)/elab/pnr.log
	$(VERILATOR) --lint-only -Wall --top-module hf_pmc_pnr_top $(LINT_VLT) $(PNR_TOP_FILES)
	@for top in $(PNR_TOPS); do \
	  echo "pnr-check: elaborating $$top"; \
	  wrapper=syn/pnr/tops/$$top.sv; \
	  [ -f $$wrapper ] || wrapper=; \
	  $(SLANG) --top $$top -f $(RTL_F) $(PNR_CRYPTO_FILES) syn/pnr/hf_pnr_pkg.sv $$wrapper -Werror -q \
	    > $(BUILD)/lint/slang_$$top.log 2>&1 || { cat $(BUILD)/lint/slang_$$top.log; exit 1; }; \
	done
	@echo "pnr-check: hf_pmc_pnr_top and $(words $(PNR_TOPS)) layout tops clean"
