# XTS write path unit test: tweak engine, read tweak store and line encryptor

XTS_WR_BUILD := $(BUILD)/xts_wr
XTS_WR_TB := dv/unit/xts/tb_hf_xts_wr.sv
XTS_WR_C := dv/model/hf_aes.c dv/model/hf_aes_dpi.c
XTS_WR_FIXTURE := dv/tests/fixtures/ieee1619_xts_aes128.txt
XTS_WR_SEED := 7
# Built like the AES pipeline test, without C++ optimization, because five pipelines take
# minutes to compile at -O2
XTS_WR_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                 --x-assign unique --x-initial unique -j $(JOBS) -CFLAGS -I$(CURDIR)/dv/model \
                 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TEST_TARGETS += test-xts-wr

.PHONY: test-xts-wr

$(XTS_WR_BUILD)/Vtb: $(CRYPTO_F) $(shell cat $(CRYPTO_F) 2>/dev/null) $(XTS_WR_TB) $(XTS_WR_C) \
    dv/model/hf_aes.h dv/mk/xts.mk
	@echo "xts_wr: building testbench"
	@mkdir -p $(@D)
	$(VERILATOR) $(XTS_WR_VFLAGS) --Mdir $(@D) -o Vtb --top-module tb_hf_xts_wr \
	  -f $(CRYPTO_F) $(XTS_WR_TB) $(addprefix $(CURDIR)/,$(XTS_WR_C)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# Pass only when the summary line shows no failure
test-xts-wr: $(XTS_WR_BUILD)/Vtb
	@echo "xts_wr: running seed $(XTS_WR_SEED)"
	@$(XTS_WR_BUILD)/Vtb +seed=$(XTS_WR_SEED) +fixture=$(XTS_WR_FIXTURE) \
	  +verilator+seed+$(XTS_WR_SEED) +verilator+rand+reset+2 2>&1 | tee $(XTS_WR_BUILD)/run.log; \
	  rc=$$?; \
	  grep -q -E "^xts_wr: [1-9][0-9]* passed, 0 failed" $(XTS_WR_BUILD)/run.log || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "xts_wr: failed, see $(XTS_WR_BUILD)/run.log"; exit 1; fi
