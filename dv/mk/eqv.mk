# Equivalence of refactored RTL, outside CI

EQY ?= eqy
EQV_DIR := $(BUILD)/eqv
EQV_JOBS ?= 2

# Each proof fails when it runs past this many seconds
EQV_TIMEOUT ?= 1800

# Host port before its tag table moved into hf_host_tags
EQV_HOST_TAGS_GOLD := 1238a81
EQV_HOST_TAGS_PROOFS := host_tags_split host_tags_split_pnr

# Tree under test, this one unless set
EQV_HOST_TAGS_GATE ?= $(CURDIR)

.PHONY: eqv-host-tags

eqv-host-tags:
	@rm -rf $(EQV_DIR)/host_tags
	@mkdir -p $(EQV_DIR)/host_tags/before
	@echo "eqv: unpacking the host port of commit $(EQV_HOST_TAGS_GOLD) as gold, gate $(EQV_HOST_TAGS_GATE)"
	@git archive $(EQV_HOST_TAGS_GOLD) rtl syn | tar -x -C $(EQV_DIR)/host_tags/before
	@status=0; \
	for proof in $(EQV_HOST_TAGS_PROOFS); do \
	  folder=$(EQV_DIR)/host_tags/$$proof; \
	  mkdir -p $$folder; \
	  ln -s ../before $$folder/gold; \
	  ln -s $(abspath $(EQV_HOST_TAGS_GATE)) $$folder/gate; \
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
