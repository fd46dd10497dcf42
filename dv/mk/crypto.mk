# AES pipeline unit test, AES and XTS model checks and vector generation

CRYPTO_F ?= rtl/crypto/crypto.f
AES_BUILD := $(BUILD)/aes
AES_TB := dv/unit/crypto/tb_hf_aes.sv
AES_C := dv/model/hf_aes.c dv/model/hf_aes_dpi.c
AES_FIXTURE_DIR := dv/tests/fixtures
AES_FIXTURES := $(AES_FIXTURE_DIR)/fips197_aes128.txt $(AES_FIXTURE_DIR)/fips197_key_expansion.txt \
                $(AES_FIXTURE_DIR)/ieee1619_xts_aes128.txt
AES_VECTORS := dv/tests/cases/xts_vectors.txt
AES_SEED := 3
AES_CC ?= gcc
AES_CFLAGS ?= -std=c99 -O2 -Wall -Wextra
# The reference model includes svdpi.h, which comes with Verilator
ENC_MODEL_C := dv/model/hf_model.c dv/model/hf_model_err.c dv/model/hf_rs.c dv/model/hf_aes.c \
               dv/unit/crypto/enc_model_test.c
ENC_MODEL_H := dv/model/hf_model.h dv/model/hf_model_err.h dv/model/hf_rs.h dv/model/hf_aes.h
# Design warnings are reported by make lint, so only errors stop this build. The model is built
# without C++ optimization, because the two pipelines take minutes to compile at -O2 and about
# 20 s at -O0, and the run at -O0 stays under 20 s.
AES_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
              --x-assign unique --x-initial unique -j $(JOBS) -CFLAGS -I$(CURDIR)/dv/model \
              -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TEST_TARGETS += test-aes

.PHONY: test-aes test-aes-model xts-vectors

$(AES_BUILD)/aes_model_test: dv/unit/crypto/aes_model_test.c dv/model/hf_aes.c dv/model/hf_aes.h
	@mkdir -p $(@D)
	$(AES_CC) $(AES_CFLAGS) -Idv/model -o $@ dv/model/hf_aes.c dv/unit/crypto/aes_model_test.c

$(AES_BUILD)/enc_model_test: $(ENC_MODEL_C) $(ENC_MODEL_H) dv/mk/crypto.mk
	@mkdir -p $(@D)
	$(AES_CC) $(AES_CFLAGS) -Idv/model \
	  -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd -o $@ $(ENC_MODEL_C) -lm

# Check the C model against every known answer and the generated vectors, then the key and
# keyed memory rules of the reference model
test-aes-model: $(AES_BUILD)/aes_model_test $(AES_BUILD)/enc_model_test
	$< $(AES_FIXTURES) $(AES_VECTORS)
	$(AES_BUILD)/enc_model_test $(AES_FIXTURE_DIR)/ieee1619_xts_aes128.txt $(AES_VECTORS)

# The file list comes from the RTL, so a missing list stops the build
$(AES_BUILD)/Vtb: $(CRYPTO_F) $(shell cat $(CRYPTO_F) 2>/dev/null) $(AES_TB) $(AES_C) \
    dv/model/hf_aes.h dv/mk/crypto.mk
	@echo "aes: building testbench"
	@mkdir -p $(@D)
	$(VERILATOR) $(AES_VFLAGS) --Mdir $(@D) -o Vtb --top-module tb_hf_aes \
	  -f $(CRYPTO_F) $(AES_TB) $(addprefix $(CURDIR)/,$(AES_C)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# Pass only when the summary line shows no failure
test-aes: test-aes-model $(AES_BUILD)/Vtb
	@echo "aes: running seed $(AES_SEED)"
	@$(AES_BUILD)/Vtb +seed=$(AES_SEED) +fixture=$(AES_FIXTURE_DIR)/fips197_aes128.txt \
	  +vectors=$(AES_VECTORS) +verilator+seed+$(AES_SEED) +verilator+rand+reset+2 \
	  2>&1 | tee $(AES_BUILD)/run.log; \
	  rc=$$?; \
	  grep -q -E "^aes: [1-9][0-9]* passed, 0 failed" $(AES_BUILD)/run.log || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "aes: failed, see $(AES_BUILD)/run.log"; exit 1; fi

# Regenerate the committed vectors; needs cryptography
xts-vectors:
	$(PYTHON) scripts/gen_xts_vectors.py --out dv/tests/cases
