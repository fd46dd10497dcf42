# Formal proofs with SymbiYosys

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := order layout tracker ownership progress tags reset keys

# Each proof with its cover run fails when it runs past this many seconds
FORMAL_TIMEOUT ?= 900

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof, then fail unless each one was proved
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  verdict=$$(cat $(FORMAL_DIR)/$$proof.verdict 2>/dev/null || echo missing); \
	  [ "$$verdict" = proved ] || { echo "formal: $$proof $$verdict"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal: all $(words $(FORMAL_PROOFS)) proofs proved"; fi; \
	exit $$status

# Run the proof, then the cover task that shows its checked cases are reached,
# one sby process at a time in the make slot of the proof (scripts/formal_run.sh).
# After the limit the runner prints the processes still running and kills them.
# Under make formal only the summary above judges the recorded verdict, so that
# one failed proof does not stop the others. Run alone, a proof fails itself.
formal: FORMAL_SUMMARY := 1

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.verdict
	@echo "formal: $* running, limit $(FORMAL_TIMEOUT) s"
	@start=$$(date +%s); \
	scripts/formal_run.sh $(SBY) dv/formal/$*/$*.sby $(FORMAL_DIR) $* $(FORMAL_TIMEOUT) \
	  $(FORMAL_DIR)/$*.log; \
	rc=$$?; \
	elapsed=$$(($$(date +%s) - start)); \
	passes=$$(grep -c "DONE (PASS, rc=0)" $(FORMAL_DIR)/$*.log); \
	if [ $$rc -eq 124 ]; then verdict="timed out"; \
	elif [ $$rc -eq 0 ] && [ $$passes -eq 2 ]; then verdict=proved; \
	elif grep -q "DONE (FAIL" $(FORMAL_DIR)/$*.log; then verdict=failed; \
	else verdict="error (status $$rc)"; fi; \
	echo "$$verdict" > $(FORMAL_DIR)/$*.verdict; \
	printf "formal: %-10s %-12s %5d s\n" "$*" "$$verdict" "$$elapsed"; \
	grep -E "failed assertion|unreached cover|counterexample trace" $(FORMAL_DIR)/$*.log | \
	  sed 's/^/  /'; \
	[ "$$verdict" = proved ] || [ -n "$(FORMAL_SUMMARY)" ]
