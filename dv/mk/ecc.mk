# RS(80,64) encoder and fast check

ECC_SV := rtl/pkg/hf_pkg.sv \
          rtl/subch/hf_ecc_tables_pkg.sv \
          rtl/subch/hf_ecc_enc.sv \
          rtl/subch/hf_ecc_check.sv

ECC_BUILD := $(BUILD)/ecc
ECC_VECTORS ?= dv/tests/cases/ecc_vectors.txt
ECC_TB_PKG := dv/unit/ecc/hf_ecc_tb_pkg.sv
ECC_TESTS := enc check
# Select testbenches by name, for example ECC_RUNS=enc, to build and run only those
ECC_RUNS ?= $(ECC_TESTS)
# Unused items of the shared package are waived, because it serves every unit
ECC_VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
              --x-assign unique --x-initial unique -j $(JOBS) \
              -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TEST_TARGETS += test-ecc

.PHONY: test-ecc ecc-tables-check $(addprefix test-ecc-,$(ECC_TESTS))

test-ecc: $(addprefix test-ecc-,$(ECC_RUNS))

# Build and run one testbench
$(foreach test,$(ECC_TESTS),$(ECC_BUILD)/$(test)/Vtb): $(ECC_BUILD)/%/Vtb: \
    $(ECC_SV) $(ECC_TB_PKG) dv/unit/ecc/tb_hf_ecc_%.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(ECC_VFLAGS) --Mdir $(@D) -o Vtb --top-module tb_hf_ecc_$* \
	  $(ECC_SV) $(ECC_TB_PKG) dv/unit/ecc/tb_hf_ecc_$*.sv > $(@D)/build.log

$(addprefix test-ecc-,$(ECC_TESTS)): test-ecc-%: $(ECC_BUILD)/%/Vtb
	$< +verilator+quiet +verilator+seed+7 +verilator+rand+reset+2 +vectors=$(ECC_VECTORS)

ecc-tables-check:
	$(PYTHON) scripts/gen_ecc_tables.py --check
