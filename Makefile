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

# Parameter end builds and the small build of the formal proofs
END_BUILDS  := LINKS=4 LINKS=16 BUCKETS=64 BUCKETS=512 SLOTS=16 SLOTS=64
FORMAL_BUILD := LINKS=2,BANKS=2,BUCKETS=8,SLOTS=4
BUILDS      := default $(END_BUILDS) $(FORMAL_BUILD)
params      = $(if $(filter default,$(1)),,$(addprefix -G,$(subst $(comma), ,$(1))))
comma       := ,

# Top-level tests, run in both simulators
TESTS       := smoke uc1 uc1_bp latency long_bp run_ctrl uc2 faults \
               reset_sort reset_link corners alias regs epoch_align two_ts_reset_bp \
               barrier_busy unlock_run skip_hold latency_aligned

# Tests run again from a random start state of the design
RANDOM_TESTS := smoke uc1 run_ctrl reset_sort reset_link

# Failing tests kept in the suite; each one is listed in the README
KNOWN_FAIL  :=

# Modules are kept apart and compiled without optimization, because the
# flattened default build takes several minutes of C++ compilation.
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --timescale 1ps/1ps --x-assign unique --x-initial unique -fno-inline -CFLAGS -O0 -j $(JOBS)

.PHONY: all lint params-of test test-unit test-top test-random test-ends test-header elab synth mutants mutant-test clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: every shipped build
# ----------------------------------------------------------------------------
lint:
	@for build in $(BUILDS); do \
	  echo "lint: $$build"; \
	  verilator --lint-only -Wall $(WAIVERS) -f $(RTL_F) $(MACRO_PORTS) --top-module $(TOP) \
	    $$(make -s --no-print-directory params-of BUILD_NAME=$$build) || exit 1; \
	  slang -Irtl/include $(filter-out +incdir%,$(shell cat $(RTL_F))) $(MACRO_PORTS) \
	    --top $(TOP) -Werror=default -q $$(make -s --no-print-directory params-of BUILD_NAME=$$build) || exit 1; \
	done
	@for file in $(filter-out +incdir%,$(shell cat $(RTL_F))); do \
	  verible-verilog-format --indentation_spaces=4 --inplace=false $$file | diff -q $$file - > /dev/null \
	    || { echo "lint: $$file is not in the Verible format"; exit 1; }; \
	done
	@echo "lint: passed"

params-of:
	@echo $(call params,$(BUILD_NAME))

# ----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  log=$(BUILD)/elab/$$(tr ',=' '__' <<< $$build).log; \
	  $(call elab_run,$(TOP),$(RTL_F) $$(make -s --no-print-directory params-of BUILD_NAME=$$build),$$log) \
	    && echo "elab: $$build" || { cat $$log; exit 1; }; \
	done
	@echo "elab: passed"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-header test-unit test-top test-random test-ends

$(BUILD)/sim/all.f: $(RTL_F) $(TB_F) $(SVA)
	@mkdir -p $(@D)
	( cat $(RTL_F); echo $(MACRO_MODEL); printf '%s\n' $(SVA); cat $(TB_F) ) > $@

$(BUILD)/sim/verilator/Vtb_top: $(BUILD)/sim/all.f $(shell cat $(RTL_F) $(TB_F) | grep -v '^+') $(SVA) \
                              $(MACRO_MODEL) $(wildcard dv/tests/*.svh)
	$(VERILATOR_SIM) -f $(BUILD)/sim/all.f --top-module tb_top --Mdir $(BUILD)/sim/verilator \
	    -o Vtb_top > $(BUILD)/sim/verilator.build.log 2>&1 || (tail -40 $(BUILD)/sim/verilator.build.log; exit 1)

test-top: $(BUILD)/sim/all.f $(BUILD)/sim/verilator/Vtb_top
	@BUILD=$(BUILD) SEED=$(SEED) JOBS=$(JOBS) KNOWN_FAIL="$(KNOWN_FAIL)" \
	  SIM_CMD="$(call sim_cmd,$(BUILD)/sim/all.f,tb_top)" \
	  VERILATED=$(BUILD)/sim/verilator/Vtb_top bash dv/regress.sh $(TESTS)

UNITS := cdc:dv/unit/cdc/tb_cdc.f:tb_cdc store:dv/unit/store/store.f:tb_store

test-random: $(BUILD)/sim/all.f $(BUILD)/sim/verilator/Vtb_top
	@BUILD=$(BUILD) SEED=$(SEED) JOBS=$(JOBS) KNOWN_FAIL="$(KNOWN_FAIL)" TAG=.rand \
	  SIM_CMD="$(call sim_cmd_random,$(BUILD)/sim/all.f,tb_top,ahs_top,$(SEED))" \
	  VERILATED=$(BUILD)/sim/verilator/Vtb_top \
	  VERILATED_ARGS="+verilator+rand+reset+2 +verilator+seed+$(SEED)" \
	  bash dv/regress.sh $(RANDOM_TESTS)

# Use case 1 and the corner cases at every end build, in the four-state simulator
END_TESTS := uc1 corners

test-ends: $(BUILD)/sim/all.f
	@mkdir -p $(BUILD)/ends; status=0; \
	for build in $(END_BUILDS); do for test in $(END_TESTS); do \
	  log=$(BUILD)/ends/$$test.$$build.log; \
	  $(call sim_run,$(BUILD)/sim/all.f,tb_top,$(SEED),-G$$build +TEST=$$test +SEED=$(SEED),$$log); \
	  if grep -Eq '^[0-9]+ passed, 0 failed' $$log; then echo "PASS $$test $$build"; \
	  elif [[ " $(KNOWN_FAIL) " == *" $$test:$$build "* ]]; then echo "known issue: $$test $$build"; \
	  else echo "FAIL $$test $$build ($$log)"; status=1; fi; \
	done; done; exit $$status

# Register header against the offsets that the testbench uses
test-header:
	@mkdir -p $(BUILD)/header
	gcc -Iinclude dv/regs/regs_c.c -o $(BUILD)/header/regs_c
	$(BUILD)/header/regs_c > $(BUILD)/header/c.txt
	$(call sim_run,dv/regs/regs.f,regs_sv,$(SEED),,$(BUILD)/header/sv.log)
	grep '^AHS_' $(BUILD)/header/sv.log > $(BUILD)/header/sv.txt
	diff $(BUILD)/header/c.txt $(BUILD)/header/sv.txt
	@echo "header: $$(wc -l < $(BUILD)/header/c.txt) values agree"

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
# Mutants: deliberate test bugs in copies of rtl/, table in dv/mutants
# ----------------------------------------------------------------------------
# Survivors still without a killing test; each one is listed in the README
KNOWN_SURVIVORS :=

mutants:
	KNOWN_SURVIVORS="$(KNOWN_SURVIVORS)" bash dv/mutants/run.sh $(BUILD)/mutants $(MUTANTS)

# One mutant's test in the simulator; run.sh calls it inside the copy
mutant-test: $(BUILD)/sim/all.f
	@case "$(MUTANT_TEST)" in \
	  unit:*) name=$${MUTANT_TEST#unit:}; \
	          entry=$$(tr ' ' '\n' <<< "$(UNITS)" | grep "^$$name:"); \
	          IFS=: read -r name list top <<< "$$entry";; \
	  *)      list=$(BUILD)/sim/all.f; top=tb_top;; \
	esac; \
	$(call sim_elab,$$list,$$top,$(BUILD)/mutant.elab.log) || { echo MUTANT-BUILD-ERROR; exit 1; }; \
	$(call sim_run,$$list,$$top,$(SEED),+TEST=$(MUTANT_TEST) +SEED=$(SEED),$(BUILD)/mutant.log); status=$$?; \
	tail -2 $(BUILD)/mutant.log; \
	[ $$status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' $(BUILD)/mutant.log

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
