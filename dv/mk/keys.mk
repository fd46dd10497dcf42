# Key store and key manager unit tests

KEYS_BUILD := $(BUILD)/keys
KEYS_C := dv/model/hf_aes.c dv/model/hf_aes_dpi.c
KEYS_SEED := 5
# Design warnings are reported by make lint, so only errors stop these builds
KEYS_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
               --x-assign unique --x-initial unique -j $(JOBS) -CFLAGS -I$(CURDIR)/dv/model

TEST_TARGETS += test-keys

.PHONY: test-keys test-key-store test-key-mgr

# Build one testbench, the file list coming from the RTL
define KEYS_TB_RULE
$(KEYS_BUILD)/$(1)/Vtb: $(KEYS_F) $(shell cat $(KEYS_F) 2>/dev/null) dv/unit/keys/tb_$(1).sv $(KEYS_C) \
    dv/model/hf_aes.h dv/mk/keys.mk
	@echo "$(1): building testbench"
	@mkdir -p $$(@D)
	$(VERILATOR) $(KEYS_VFLAGS) --Mdir $$(@D) -o Vtb --top-module tb_$(1) \
	  -f $(KEYS_F) dv/unit/keys/tb_$(1).sv $(addprefix $(CURDIR)/,$(KEYS_C)) > $$(@D)/build.log 2>&1 \
	  || { tail -40 $$(@D)/build.log; exit 1; }
endef
$(eval $(call KEYS_TB_RULE,hf_key_store))
$(eval $(call KEYS_TB_RULE,hf_key_mgr))

# Pass only when the summary line shows no failure
define KEYS_RUN
	@echo "$(1): running seed $(KEYS_SEED)"
	@$(KEYS_BUILD)/hf_$(1)/Vtb +seed=$(KEYS_SEED) +verilator+seed+$(KEYS_SEED) +verilator+rand+reset+2 \
	  2>&1 | tee $(KEYS_BUILD)/hf_$(1)/run.log; \
	  rc=$$?; \
	  grep -q -E "^$(1): [1-9][0-9]* passed, 0 failed" $(KEYS_BUILD)/hf_$(1)/run.log || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "$(1): failed, see $(KEYS_BUILD)/hf_$(1)/run.log"; exit 1; fi
endef

test-key-store: $(KEYS_BUILD)/hf_key_store/Vtb
	$(call KEYS_RUN,key_store)

test-key-mgr: $(KEYS_BUILD)/hf_key_mgr/Vtb
	$(call KEYS_RUN,key_mgr)

test-keys: test-key-store test-key-mgr
