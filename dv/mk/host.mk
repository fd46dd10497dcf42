# Host slice unit tests: address decoder, host port, firewall, pool map and extent manager

# The primitive list is set in prim.mk, which is read after this file
PRIM_F ?= rtl/prim/hf_prim.f
HOST_F := rtl/host/host.f
HOST_BUILD := $(BUILD)/host
HOST_TESTS := addr_decode host_port firewall pool_map
HOST_VLT := dv/unit/host/host.vlt
HOST_VFLAGS := --binary --timing --assert -Wall -j $(JOBS) --x-assign unique --x-initial unique
# Build the models without optimization, which halves the build that every mutant of the
# unit repeats and costs a few seconds of run time
HOST_VFLAGS += -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
HOST_RUN_FLAGS := +verilator+seed+1 +verilator+rand+reset+2

# The host port test runs on its built-in seed and on two more
HOST_PORT_SEEDS := default deadbeefcafef00d 2468ace013579bdf
# Select runs as test or test:seed, for example HOST_RUNS=host_port:deadbeefcafef00d, to build
# and run only those
HOST_RUNS ?= addr_decode $(addprefix host_port:,$(HOST_PORT_SEEDS)) firewall pool_map
HOST_RUN_TESTS := $(sort $(foreach run,$(HOST_RUNS),$(firstword $(subst :, ,$(run)))))

HOST_RTL_addr_decode := rtl/host/hf_addr_decode.sv
HOST_RTL_host_port := rtl/host/hf_ingress_fifo.sv rtl/host/hf_host_contain.sv rtl/host/hf_host_tags.sv \
  rtl/host/hf_host_port.sv
HOST_RTL_firewall := rtl/core/hf_ext_mgr.sv rtl/core/hf_pool_map.sv rtl/host/hf_firewall.sv
HOST_RTL_pool_map := rtl/core/hf_ext_mgr.sv rtl/core/hf_pool_map.sv rtl/core/hf_trk_snap.sv

# Verilate the host port testbench without Verilator's own optimizations. They took about 150
# of its 270 processor seconds of build, which every host port mutant repeats, and each seed
# then runs in about 64 s instead of 31 s with the same check counts.
HOST_OPT_host_port := -O0

define HOST_TEST_RULE
$(HOST_BUILD)/$(1)/Vtb: rtl/pkg/hf_pkg.sv $(shell cat $(PRIM_F)) $(HOST_RTL_$(1)) \
    dv/unit/host/tb_hf_$(1).sv $(HOST_VLT) $(HOST_F)
	@echo "host: building $(1)"
	@mkdir -p $(HOST_BUILD)/$(1)
	$(VERILATOR) $(HOST_VFLAGS) $(HOST_OPT_$(1)) --Mdir $(HOST_BUILD)/$(1) --top-module tb_hf_$(1) -o Vtb \
	  $(HOST_VLT) rtl/pkg/hf_pkg.sv -f $(PRIM_F) $(HOST_RTL_$(1)) dv/unit/host/tb_hf_$(1).sv \
	  > $(HOST_BUILD)/$(1)/build.log 2>&1 || { tail -40 $(HOST_BUILD)/$(1)/build.log; exit 1; }
endef

$(foreach test,$(HOST_TESTS),$(eval $(call HOST_TEST_RULE,$(test))))

.PHONY: test-host
test-host: $(foreach test,$(HOST_RUN_TESTS),$(HOST_BUILD)/$(test)/Vtb)
	@status=0; \
	for run in $(HOST_RUNS); do \
	  test=$${run%%:*}; \
	  seed=$${run#*:}; \
	  log=$(HOST_BUILD)/$$test/run.log; \
	  flags=""; \
	  if [ "$$seed" = "$$run" ]; then \
	    echo "host: running $$test"; \
	  elif [ "$$seed" = default ]; then \
	    echo "host: running $$test on its default seed"; \
	  else \
	    log=$(HOST_BUILD)/$$test/run_$$seed.log; \
	    flags=+seed=$$seed; \
	    echo "host: running $$test with seed $$seed"; \
	  fi; \
	  $(HOST_BUILD)/$$test/Vtb $(HOST_RUN_FLAGS) $$flags > $$log 2>&1; \
	  rc=$$?; \
	  grep -E "^(addr_decode|host_port|firewall|pool_map): [0-9]+ passed" $$log \
	    || echo "host: $$test printed no result line"; \
	  if [ $$rc -ne 0 ] || ! grep -qE ": [0-9]+ passed, 0 failed" $$log; then \
	    echo "host: $$run failed with status $$rc"; \
	    tail -20 $$log; \
	    status=1; \
	  fi; \
	  [ -z "$(FAIL_FAST)" ] || [ $$status -eq 0 ] || break; \
	done; \
	exit $$status

TEST_TARGETS += test-host
