# Equivalence of refactored RTL, outside CI

EQY ?= eqy
EQV_DIR := $(BUILD)/eqv
EQV_JOBS ?= 2

# Each proof fails when it runs past this many seconds
EQV_TIMEOUT ?= 1800

# Host port before its tag table moved into hf_host_tags
EQV_HOST_TAGS_GOLD := 1238a81
EQV_HOST_TAGS_PROOFS := host_tags_split host_tags_split_pnr

# Tree under test. The split ended at the commit below, and the timed-out
# write flag was then read from the staged tag rather than the pick, a
# sequential change that no net match can follow, so that commit is the
# default.
EQV_HOST_TAGS_GATE_REV := 49dd745
EQV_HOST_TAGS_GATE ?=

.PHONY: eqv-host-tags

eqv-host-tags:
	@rm -rf $(EQV_DIR)/host_tags
	@mkdir -p $(EQV_DIR)/host_tags/before
	@echo "eqv: unpacking the host port of commit $(EQV_HOST_TAGS_GOLD) as gold, gate $(or $(EQV_HOST_TAGS_GATE),commit $(EQV_HOST_TAGS_GATE_REV))"
	@git archive $(EQV_HOST_TAGS_GOLD) rtl syn | tar -x -C $(EQV_DIR)/host_tags/before
	@if [ -z "$(EQV_HOST_TAGS_GATE)" ]; then \
	  mkdir -p $(EQV_DIR)/host_tags/after; \
	  git archive $(EQV_HOST_TAGS_GATE_REV) rtl syn | tar -x -C $(EQV_DIR)/host_tags/after; \
	fi
	@status=0; \
	for proof in $(EQV_HOST_TAGS_PROOFS); do \
	  folder=$(EQV_DIR)/host_tags/$$proof; \
	  mkdir -p $$folder; \
	  ln -s ../before $$folder/gold; \
	  ln -s $(if $(EQV_HOST_TAGS_GATE),$(abspath $(EQV_HOST_TAGS_GATE)),../after) $$folder/gate; \
	  echo "eqv: $$proof running, limit $(EQV_TIMEOUT) s"; \
	  start=$$(date +%s); \
	  (cd $$folder && timeout $(EQV_TIMEOUT) $(EQY) -f -j $(EQV_JOBS) -d run \
	    $(CURDIR)/dv/mutants/eqy/$$proof.eqy) > $$folder/eqy.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && [ -e $$folder/run/PASS ]; then verdict=equivalent; \
	  elif [ $$rc -eq 124 ]; then verdict="timed out"; \
	  else verdict="failed (status $$rc)"; fi; \
	  printf "eqv: %-20s %-12s %5d s\n" "$$proof" "$$verdict" "$$(($$(date +%s) - start))"; \
	  grep -E "Failed to prove|ERROR" $$folder/eqy.log | sed 's/^/  /'; \
	  [ "$$verdict" = equivalent ] || status=1; \
	done; \
	exit $$status
