# ============================================================================
# Makefile : lint, test, elaboration and synthesis
# ============================================================================

include tools/flow.mk

BUILD       ?= build
TOP         := ahs_top
RTL_F       := rtl/ahs.f
SVA         := $(sort $(wildcard rtl/sva/*.sv))
WAIVERS     := rtl/lint/waivers.vlt
MACRO_PORTS := syn/macros/fakeram7_2048x39.v
MACRO_MODEL := dv/models/fakeram7_2048x39.v
TB_F        := dv/tb/tb.f
SEED        ?= 1
JOBS        ?= $(shell nproc)
SHELL       := /bin/bash

# Top-level tests, run in both simulators
TESTS       := smoke uc1 uc1_bp latency long_bp run_ctrl uc2 faults \
               reset_sort reset_link corners alias regs

# Failing tests kept in the suite; each one is listed in the README
KNOWN_FAIL  :=

# Modules are kept apart and compiled without optimization, because the
# flattened default build takes several minutes of C++ compilation.
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --timescale 1ps/1ps --x-assign unique --x-initial unique -fno-inline -CFLAGS -O0 -j $(JOBS)

.PHONY: all lint test test-unit test-top elab synth clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: every shipped build
# ----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall $(WAIVERS) -f $(RTL_F) $(MACRO_PORTS) --top-module $(TOP)
	slang -Irtl/include $(filter-out +incdir%,$(shell cat $(RTL_F))) $(MACRO_PORTS) \
	      --top $(TOP) -Werror=default
	@echo "lint: passed"

# ----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(TOP),$(RTL_F),$(BUILD)/elab/elab.log) || (cat $(BUILD)/elab/elab.log; exit 1)
	@echo "elab: passed"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-unit test-top

$(BUILD)/sim/all.f: $(RTL_F) $(TB_F) $(SVA)
	@mkdir -p $(@D)
	( cat $(RTL_F); echo $(MACRO_MODEL); printf '%s\n' $(SVA); cat $(TB_F) ) > $@

$(BUILD)/sim/verilator/Vtb_top: $(BUILD)/sim/all.f $(shell cat $(RTL_F) $(TB_F) | grep -v '^+') $(SVA)
	$(VERILATOR_SIM) -f $(BUILD)/sim/all.f --top-module tb_top --Mdir $(BUILD)/sim/verilator \
	    -o Vtb_top > $(BUILD)/sim/verilator.build.log 2>&1 || (tail -40 $(BUILD)/sim/verilator.build.log; exit 1)

test-top: $(BUILD)/sim/all.f $(BUILD)/sim/verilator/Vtb_top
	@BUILD=$(BUILD) SEED=$(SEED) JOBS=$(JOBS) KNOWN_FAIL="$(KNOWN_FAIL)" \
	  SIM_CMD="$(call sim_cmd,$(BUILD)/sim/all.f,tb_top)" \
	  VERILATED=$(BUILD)/sim/verilator/Vtb_top bash dv/regress.sh $(TESTS)

UNITS := cdc:dv/unit/cdc/tb_cdc.f:tb_cdc store:dv/unit/store/store.f:tb_store

test-unit:
	@mkdir -p $(BUILD)/unit
	@status=0; for unit in $(UNITS); do \
	  IFS=: read -r name list top <<< "$$unit"; \
	  log=$(BUILD)/unit/$$name.sim.log; \
	  $(call sim_run,$$list,$$top,$(SEED),,$$log); \
	  if grep -Eq '^[0-9]+ passed, 0 failed' $$log; then echo "PASS $$name sim"; \
	  else echo "FAIL $$name sim ($$log)"; status=1; fi; \
	  log=$(BUILD)/unit/$$name.verilator.log; \
	  $(VERILATOR_SIM) -f $$list --top-module $$top --Mdir $(BUILD)/unit/$$name -o V$$top > $$log 2>&1 && \
	    $(BUILD)/unit/$$name/V$$top +SEED=$(SEED) >> $$log 2>&1; \
	  if grep -Eq '^[0-9]+ passed, 0 failed' $$log; then echo "PASS $$name verilator"; \
	  else echo "FAIL $$name verilator ($$log)"; status=1; fi; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Synthesis of the default build at ASAP7
# ----------------------------------------------------------------------------
synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(BUILD)/synth,$(BUILD)/synth/synth.log) || (tail -40 $(BUILD)/synth/synth.log; exit 1)
	@for clock in sort_clk link_clk; do \
	  slack=$$(grep -m1 -Eo '^ *-?[0-9.]+ +slack' $(BUILD)/synth/setup_$$clock.rpt | awk '{print $$1}'); \
	  [ -n "$$slack" ] || { echo "synth: no slack found for $$clock"; exit 1; }; \
	  echo "worst setup slack $$clock: $$slack ps"; \
	done
	@grep -m1 -E '^ +[0-9]+ +[0-9.]+ cells' $(BUILD)/synth/cells.rpt | awk '{print "cells:", $$1, "area:", $$2}'
	@grep -Eo '[0-9]+ cells, [0-9]+ of them registers' $(BUILD)/synth/synth.log | tail -1

clean:
	rm -rf $(BUILD)
