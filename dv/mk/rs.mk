# RS codec unit test and vector generation

RS_BUILD := $(BUILD)/rs
RS_CC ?= gcc
RS_CFLAGS ?= -std=c99 -O2 -Wall -Wextra
RS_SOURCES := dv/model/hf_rs.c dv/unit/rs/rs_test.c
RS_VECTORS := dv/tests/cases/ecc_vectors.txt dv/tests/cases/ecc_decode_vectors.txt \
              dv/tests/cases/corr_vectors.txt

TEST_TARGETS += test-rs

.PHONY: test-rs ecc-vectors

$(RS_BUILD)/rs_test: $(RS_SOURCES) dv/model/hf_rs.h
	@mkdir -p $(RS_BUILD)
	$(RS_CC) $(RS_CFLAGS) -Idv/model -o $@ $(RS_SOURCES) -lm

test-rs: $(RS_BUILD)/rs_test
	$(RS_BUILD)/rs_test $(RS_VECTORS)

# Regenerate the committed vectors; needs galois and reedsolo
ecc-vectors:
	$(PYTHON) scripts/gen_ecc_vectors.py --out dv/tests/cases
