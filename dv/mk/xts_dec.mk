# XTS read decryption unit test, lint and elaboration

XTS_DEC_F := rtl/crypto/xts_dec.f
XTS_DEC_BUILD := $(BUILD)/xts_dec
XTS_DEC_TB := dv/unit/xts/tb_hf_xts_dec.sv
XTS_DEC_C := dv/model/hf_aes.c dv/model/hf_aes_dpi.c
XTS_DEC_FIXTURE := dv/tests/fixtures/ieee1619_xts_aes128.txt
XTS_DEC_SEED := 7
# Built at -O0 like the AES testbench, because five pipelines take minutes to compile at -O2
XTS_DEC_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                  --x-assign unique --x-initial unique -j $(JOBS) -CFLAGS -I$(CURDIR)/dv/model \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TEST_TARGETS += test-xts-dec

.PHONY: test-xts-dec lint-xts-dec elab-xts-dec

# The decryptor is not in the block yet, so the crypto lint and elaboration cover it
lint-crypto: lint-xts-dec
elab-crypto: elab-xts-dec

lint-xts-dec:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module hf_xts_dec $(LINT_VLT) -f $(XTS_DEC_F)
	$(SLANG) --top hf_xts_dec -f $(XTS_DEC_F) -Werror 2>&1 | tee $(BUILD)/lint/slang_xts_dec.log

elab-xts-dec:
	@mkdir -p $(BUILD)/elab
	@echo "elab: elaborating the XTS read decryptor"
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/xts_dec.log -c syn/elab.tcl -- xts_dec
	@grep -h "^elab: " $(BUILD)/elab/xts_dec.log

$(XTS_DEC_BUILD)/Vtb: $(XTS_DEC_F) $(shell cat $(XTS_DEC_F) 2>/dev/null) $(XTS_DEC_TB) $(XTS_DEC_C) \
    dv/model/hf_aes.h dv/mk/xts_dec.mk
	@echo "xts_dec: building testbench"
	@mkdir -p $(@D)
	$(VERILATOR) $(XTS_DEC_VFLAGS) --Mdir $(@D) -o Vtb --top-module tb_hf_xts_dec \
	  -f $(XTS_DEC_F) $(XTS_DEC_TB) $(addprefix $(CURDIR)/,$(XTS_DEC_C)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# Pass only when the summary line shows no failure
test-xts-dec: $(XTS_DEC_BUILD)/Vtb
	@echo "xts_dec: running seed $(XTS_DEC_SEED)"
	@$(XTS_DEC_BUILD)/Vtb +seed=$(XTS_DEC_SEED) +fixture=$(XTS_DEC_FIXTURE) \
	  +verilator+seed+$(XTS_DEC_SEED) +verilator+rand+reset+2 \
	  2>&1 | tee $(XTS_DEC_BUILD)/run.log; \
	  rc=$$?; \
	  grep -q -E "^xts_dec: [1-9][0-9]* passed, 0 failed" $(XTS_DEC_BUILD)/run.log || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "xts_dec: failed, see $(XTS_DEC_BUILD)/run.log"; exit 1; fi

# Synthesis of the unit alone reads its own file list
SYNTH_F_hf_xts_dec := $(XTS_DEC_F)
$(SYNTH_BUILD)/hf_xts_dec/status: $(shell cat $(XTS_DEC_F)) $(XTS_DEC_F)
