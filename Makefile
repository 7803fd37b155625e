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
               barrier_busy unlock_run skip_hold latency_aligned wrap31 wrap32 \
               reset_link_held filters unwrap_race time_invalid reset_first_cycle \
               wrap_sort_reset lock_verify reset_sort_drain stat_clear link_enable \
               close_race reset_link_barrier \
               stat_clear_run enable_idle lock_cfg six_ts_reset ts_reset_burst \
               close_burst ts_reset_cancel lateness_full skip_no_target token_wait \
               start_after_reset reset_sort_overflow \
               resync_hold reset_sort_twice reset_near_lateness

# Every top-level test runs again from a random start state of the design in
# Verilator, and these also in the four-state simulator
RANDOM_TESTS := smoke uc1 run_ctrl reset_sort reset_link

# Failing tests kept in the suite; each one is listed in the README
KNOWN_FAIL  :=

# Modules are kept apart and compiled without optimization, because the
# flattened default build takes several minutes of C++ compilation. Every
# Verilator test binary counts line, branch and cover point hits, which make
# coverage merges. At most BUILD_SLOTS models build at once, each with up to
# four compile jobs, because one model's testbench file alone takes up to
# 3 GB to compile.
BUILD_SLOTS   ?= 4
VERILATOR_SIM := bash dv/regress.sh slot $(BUILD)/.slots $(BUILD_SLOTS) \
                 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --timescale 1ps/1ps --x-assign unique --x-initial unique -fno-inline -CFLAGS -O0 \
                 -j $(shell echo $$(( $(JOBS) < 4 ? $(JOBS) : 4 ))) --coverage-line --coverage-user
COVERAGE_DIR = $(BUILD)/coverage

# Every build and every check run is a make target of its own, so that make
# -j shares the cores among all of them. A build in a target name is written
# LINKS-4 or LINKS-2+BANKS-2, because make reads '=' there as an assignment.
tag         = $(subst =,-,$(subst $(comma),+,$(1)))
untag       = $(subst -,=,$(subst +,$(comma),$(1)))
verdict     = bash dv/regress.sh verdict
summary     = bash dv/regress.sh summary

.PHONY: all lint lint-format params-of test test-builds test-unit test-top test-random test-ends test-header coverage elab synth pnr equiv gates mutants mutant-test clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: every shipped build
# ----------------------------------------------------------------------------
lint: $(foreach build,$(BUILDS),lint-$(call tag,$(build))) lint-format tf-lint cdb-lint

lint-%:
	@mkdir -p $(BUILD)/lint; log=$(BUILD)/lint/$*.log; \
	{ verilator --lint-only -Wall $(WAIVERS) -f $(RTL_F) $(MACRO_PORTS) --top-module $(TOP) \
	    $(call params,$(call untag,$*)) && \
	  slang -Irtl/include $(filter-out +incdir%,$(shell cat $(RTL_F))) $(MACRO_PORTS) \
	    --top $(TOP) -Werror=default -q $(call params,$(call untag,$*)); } > $$log 2>&1 \
	  && echo "PASS lint $(call untag,$*)" || { cat $$log; echo "FAIL lint $(call untag,$*) ($$log)"; exit 1; }

lint-format:
	@for file in $(filter-out +incdir%,$(shell cat $(RTL_F))); do \
	  verible-verilog-format --indentation_spaces=4 --inplace=false $$file | diff -q $$file - > /dev/null \
	    || { echo "FAIL lint format: $$file is not in the Verible format"; exit 1; }; \
	done; echo "PASS lint format"

params-of:
	@echo $(call params,$(BUILD_NAME))

# ----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: $(foreach build,$(BUILDS),elab-$(call tag,$(build))) tf-elab cdb-elab

elab-%:
	@mkdir -p $(BUILD)/elab; log=$(BUILD)/elab/$*.log; \
	$(call elab_run,$(TOP),$(RTL_F) $(call params,$(call untag,$*)),$$log) \
	  && echo "PASS elab $(call untag,$*)" || { cat $$log; echo "FAIL elab $(call untag,$*) ($$log)"; exit 1; }

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-builds test-header test-unit test-top test-random test-ends tf-test chain-test cdb-test chain-cdb-test

# Runs of one testbench in both simulators and from a random start state:
# $(call run_rules,LOGS,BINARY,FILELIST,TOP,DUT,COVERAGE,KNOWN_FAIL)
define run_rules
$(1)/%.verilator.log: $(2) FORCE
	@mkdir -p $$(@D) $(6); rm -f $(6)/$$*.dat
	@$(2) +TEST=$$* +SEED=$$(SEED) +verilator+coverage+file+$(6)/$$*.dat > $$@ 2>&1; \
	  $$(verdict) "$$* verilator" $$@ $$$$? "$(7)"

$(1)/%.verilator.rand.log: $(2) FORCE
	@mkdir -p $$(@D) $(6); rm -f $(6)/$$*.rand.dat
	@$(2) +verilator+rand+reset+2 +verilator+seed+$$(SEED) +TEST=$$* +SEED=$$(SEED) \
	  +verilator+coverage+file+$(6)/$$*.rand.dat > $$@ 2>&1; $$(verdict) "$$* verilator.rand" $$@ $$$$? "$(7)"

$(1)/%.sim.log: $(3) FORCE
	@mkdir -p $$(@D)
	@$$(call sim_cmd,$(3),$(4)) $$(SEED) +TEST=$$* +SEED=$$(SEED) > $$@ 2>&1; $$(verdict) "$$* sim" $$@ $$$$? "$(7)"

$(1)/%.sim.rand.log: $(3) FORCE
	@mkdir -p $$(@D)
	@$$(call sim_cmd_random,$(3),$(4),$(5),$$(SEED)) $$(SEED) +TEST=$$* +SEED=$$(SEED) > $$@ 2>&1; \
	  $$(verdict) "$$* sim.rand" $$@ $$$$? "$(7)"
endef

.PHONY: FORCE
FORCE:

# Each Verilator build writes its own copy of the file list. A prerequisite
# still being made when make first reaches a build would hold the build back
# until make has started every other job it can.
SIM_LIST = ( cat $(RTL_F); echo $(MACRO_MODEL); printf '%s\n' $(SVA); cat $(TB_F) )

$(BUILD)/sim/all.f: $(RTL_F) $(TB_F) $(SVA)
	@mkdir -p $(@D)
	@$(SIM_LIST) > $@

$(BUILD)/sim/verilator/Vtb_top: $(RTL_F) $(TB_F) $(shell cat $(RTL_F) $(TB_F) | grep -v '^+') $(SVA) \
                              $(MACRO_MODEL) $(wildcard dv/tests/*.svh)
	@mkdir -p $(@D); $(SIM_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f --top-module tb_top --Mdir $(BUILD)/sim/verilator -o Vtb_top \
	    > $(BUILD)/sim/verilator.build.log 2>&1 || { tail -40 $(BUILD)/sim/verilator.build.log; echo "FAIL build $@"; exit 1; }

TOP_LOGS    = $(BUILD)/sim/logs
TOP_RUNS    = $(foreach test,$(TESTS),$(TOP_LOGS)/$(test).verilator.log $(TOP_LOGS)/$(test).sim.log)
RANDOM_RUNS = $(foreach test,$(TESTS),$(TOP_LOGS)/$(test).verilator.rand.log) \
              $(foreach test,$(RANDOM_TESTS),$(TOP_LOGS)/$(test).sim.rand.log)

$(eval $(call run_rules,$(TOP_LOGS),$(BUILD)/sim/verilator/Vtb_top,$(BUILD)/sim/all.f,tb_top,$(TOP),$(COVERAGE_DIR),$(KNOWN_FAIL)))

test-top: $(TOP_RUNS)
	@$(summary) test-top $(addsuffix .verdict,$^)

test-random: $(RANDOM_RUNS)
	@$(summary) test-random $(addsuffix .verdict,$^)

UNITS := cdc:dv/unit/cdc/tb_cdc.f:tb_cdc store:dv/unit/store/store.f:tb_store

# Use case 1 and the corner cases at every end build, in the four-state simulator
END_TESTS := uc1 corners
END_RUNS   = $(foreach build,$(END_BUILDS),$(foreach test,$(END_TESTS),$(BUILD)/ends/$(test).$(call tag,$(build)).log))

$(BUILD)/ends/%.log: $(BUILD)/sim/all.f FORCE
	@mkdir -p $(@D)
	@$(call sim_run,$(BUILD)/sim/all.f,tb_top,$(SEED),-G$(call untag,$(subst .,,$(suffix $*))) +TEST=$(basename $*) +SEED=$(SEED),$@); \
	  $(verdict) "$(basename $*) $(call untag,$(subst .,,$(suffix $*))) sim" $@ $$? "$(KNOWN_FAIL)"

test-ends: $(END_RUNS)
	@$(summary) test-ends $(addsuffix .verdict,$^)

# Register header against the offsets that the testbench uses
test-header:
	@mkdir -p $(BUILD)/header
	gcc -Iinclude dv/regs/regs_c.c -o $(BUILD)/header/regs_c
	$(BUILD)/header/regs_c > $(BUILD)/header/c.txt
	$(call sim_run,dv/regs/regs.f,regs_sv,$(SEED),,$(BUILD)/header/sv.log)
	grep '^AHS_' $(BUILD)/header/sv.log > $(BUILD)/header/sv.txt
	diff $(BUILD)/header/c.txt $(BUILD)/header/sv.txt
	@echo "header: $$(wc -l < $(BUILD)/header/c.txt) values agree"

# Unit testbenches: $(call unit_rules,NAME,FILELIST,TOP)
define unit_rules
$(BUILD)/unit/$(1)/V$(3): $(2) $$(shell grep -v '^+' $(2))
	@mkdir -p $$(@D)
	@$$(VERILATOR_SIM) -f $(2) --top-module $(3) --Mdir $$(@D) -o $$(@F) > $$(@D).build.log 2>&1 \
	  || { tail -40 $$(@D).build.log; echo "FAIL build $$@"; exit 1; }

$(BUILD)/unit/$(1).verilator.log: $(BUILD)/unit/$(1)/V$(3) FORCE
	@mkdir -p $$(COVERAGE_DIR); rm -f $$(COVERAGE_DIR)/unit.$(1).dat
	@$$< +SEED=$$(SEED) +verilator+coverage+file+$$(COVERAGE_DIR)/unit.$(1).dat > $$@ 2>&1; \
	  $$(verdict) "$(1) verilator" $$@ $$$$?

$(BUILD)/unit/$(1).sim.log: FORCE
	@mkdir -p $$(@D)
	@$$(call sim_run,$(2),$(3),$$(SEED),,$$@); $$(verdict) "$(1) sim" $$@ $$$$?
endef

unit_field = $(word $(2),$(subst :, ,$(1)))
$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(call unit_field,$(unit),1),$(call unit_field,$(unit),2),$(call unit_field,$(unit),3))))
UNIT_RUNS  = $(foreach unit,$(UNITS),$(BUILD)/unit/$(call unit_field,$(unit),1).sim.log \
                                     $(BUILD)/unit/$(call unit_field,$(unit),1).verilator.log)
UNIT_BINS  = $(foreach unit,$(UNITS),$(BUILD)/unit/$(call unit_field,$(unit),1)/V$(call unit_field,$(unit),3))

test-unit: $(UNIT_RUNS)
	@$(summary) test-unit $(addsuffix .verdict,$^)

# ----------------------------------------------------------------------------
# Track finder (ahs_tf_top): lint, elaboration and tests
# ----------------------------------------------------------------------------
TF_TOP       := ahs_tf_top
TF_RTL_F     := rtl/tf/ahs_tf.f
TF_SVA       := $(sort $(wildcard rtl/tf/sva/*.sv))
TF_TB_F      := dv/tf/tb/tb.f
TF_END_BUILDS := H=16 H=64 LINKS=4 LINKS=16 OUT_DEPTH=32 OUT_DEPTH=128
TF_BUILDS    := default $(TF_END_BUILDS)

# Top-level tests of the track finder, run in both simulators
TF_TESTS     := model smoke regs rate rate_target efficiency efficiency_noise overload format epoch backpressure \
                enable settings counters reset corners random slots_full slots_discard slots_events slots_disable \
                slots_reset slots_backpressure slots_runs slots_nonadjacent geometry saturation pair_none pair_cap \
                pair_prev pair_markers pair_credits pair_ratio_write pair_count

# Every test runs again from a random start state of the design in Verilator,
# and these also in the four-state simulator
TF_RANDOM_TESTS := smoke rate format epoch reset corners slots_full slots_reset pair_none pair_credits

# Tests run at every end build, in both simulators
TF_END_TESTS := rate corners

# Failing tests kept in the suite; each one is listed in the README, as test,
# test:simulator or, at an end build, test:build
TF_KNOWN_FAIL :=

TF_SIM       = $(BUILD)/tf
TF_SOURCES   = $(shell cat $(TF_RTL_F) $(TF_TB_F) | grep -v '^+') $(TF_SVA) $(wildcard dv/tf/tests/*.svh)
TF_VERILATED = $(TF_SIM)/verilator/Vtb_tf_top
TF_END_DIR   = $(TF_SIM)/ends
TF_END_BINS  = $(foreach build,$(TF_END_BUILDS),$(TF_END_DIR)/$(subst =,-,$(build))/Vtb_tf_top)

.PHONY: tf-lint tf-lint-format tf-elab tf-test tf-test-top tf-test-random tf-test-ends tf-test-unit

tf-lint: $(foreach build,$(TF_BUILDS),tf-lint-$(call tag,$(build))) tf-lint-format

tf-lint-%:
	@mkdir -p $(BUILD)/lint; log=$(BUILD)/lint/tf_$*.log; \
	{ verilator --lint-only -Wall $(WAIVERS) -f $(TF_RTL_F) --top-module $(TF_TOP) $(call params,$(call untag,$*)) && \
	  slang $(filter-out +incdir%,$(shell cat $(TF_RTL_F))) -Irtl/tf/include \
	    --top $(TF_TOP) -Werror=default -q $(call params,$(call untag,$*)); } > $$log 2>&1 \
	  && echo "PASS lint tf $(call untag,$*)" || { cat $$log; echo "FAIL lint tf $(call untag,$*) ($$log)"; exit 1; }

tf-lint-format:
	@for file in $(filter-out +incdir%,$(shell cat $(TF_RTL_F))); do \
	  verible-verilog-format --indentation_spaces=4 --inplace=false $$file | diff -q $$file - > /dev/null \
	    || { echo "FAIL lint tf format: $$file is not in the Verible format"; exit 1; }; \
	done; echo "PASS lint tf format"

tf-elab: $(foreach build,$(TF_BUILDS),tf-elab-$(call tag,$(build)))

tf-elab-%:
	@mkdir -p $(BUILD)/elab; log=$(BUILD)/elab/tf_$*.log; \
	$(call elab_run,$(TF_TOP),$(TF_RTL_F) $(call params,$(call untag,$*)),$$log) \
	  && echo "PASS elab tf $(call untag,$*)" || { cat $$log; echo "FAIL elab tf $(call untag,$*) ($$log)"; exit 1; }

TF_LIST = ( cat $(TF_RTL_F); printf '%s\n' $(TF_SVA); cat $(TF_TB_F) )

$(TF_SIM)/all.f: $(TF_RTL_F) $(TF_TB_F) $(TF_SVA)
	@mkdir -p $(@D)
	@$(TF_LIST) > $@

$(TF_VERILATED): $(TF_RTL_F) $(TF_TB_F) $(TF_SOURCES)
	@mkdir -p $(@D); $(TF_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f --top-module tb_tf_top --Mdir $(@D) -o $(@F) \
	    > $(TF_SIM)/verilator.build.log 2>&1 || { tail -40 $(TF_SIM)/verilator.build.log; echo "FAIL build $@"; exit 1; }

# One Verilator binary per end build, in a folder named after the build
$(TF_END_DIR)/%/Vtb_tf_top: $(TF_RTL_F) $(TF_TB_F) $(TF_SOURCES)
	@mkdir -p $(@D); $(TF_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f -G$(subst -,=,$*) --top-module tb_tf_top --Mdir $(@D) -o $(@F) \
	    > $(@D).build.log 2>&1 || { tail -40 $(@D).build.log; echo "FAIL build $@"; exit 1; }

tf-test: tf-test-top tf-test-random tf-test-ends tf-test-unit

TF_LOGS        = $(TF_SIM)/sim/logs
TF_TOP_RUNS    = $(foreach test,$(TF_TESTS),$(TF_LOGS)/$(test).verilator.log $(TF_LOGS)/$(test).sim.log)
TF_RANDOM_RUNS = $(foreach test,$(TF_TESTS),$(TF_LOGS)/$(test).verilator.rand.log) \
                 $(foreach test,$(TF_RANDOM_TESTS),$(TF_LOGS)/$(test).sim.rand.log)

$(eval $(call run_rules,$(TF_LOGS),$(TF_VERILATED),$(TF_SIM)/all.f,tb_tf_top,$(TF_TOP),$(TF_SIM)/coverage,$(TF_KNOWN_FAIL)))

tf-test-top: $(TF_TOP_RUNS)
	@$(summary) tf-test-top $(addsuffix .verdict,$^)

tf-test-random: $(TF_RANDOM_RUNS)
	@$(summary) tf-test-random $(addsuffix .verdict,$^)

# End-build runs in both simulators: $(call tf_end_rules,BUILD_TAG)
define tf_end_rules
$(TF_END_DIR)/%.$(1).verilator.log: $(TF_END_DIR)/$(1)/Vtb_tf_top FORCE
	@$$< +TEST=$$* +SEED=$$(SEED) +verilator+coverage+file+$$(basename $$@).dat > $$@ 2>&1; \
	  $$(verdict) "$$* $(call untag,$(1)) verilator" $$@ $$$$? "$$(TF_KNOWN_FAIL)"

$(TF_END_DIR)/%.$(1).sim.log: $(TF_SIM)/all.f FORCE
	@mkdir -p $$(@D)
	@$$(call sim_run,$(TF_SIM)/all.f,tb_tf_top,$$(SEED),-G$(call untag,$(1)) +TEST=$$* +SEED=$$(SEED),$$@); \
	  $$(verdict) "$$* $(call untag,$(1)) sim" $$@ $$$$? "$$(TF_KNOWN_FAIL)"
endef

$(foreach build,$(TF_END_BUILDS),$(eval $(call tf_end_rules,$(call tag,$(build)))))
TF_END_RUNS = $(foreach build,$(TF_END_BUILDS),$(foreach test,$(TF_END_TESTS),$(foreach sim,sim verilator,\
                $(TF_END_DIR)/$(test).$(call tag,$(build)).$(sim).log)))

tf-test-ends: $(TF_END_RUNS)
	@$(summary) tf-test-ends $(addsuffix .verdict,$^)

# Unit testbench of the fit, in both simulators; a failure listed in
# TF_KNOWN_FAIL as fit or fit:simulator is reported and not counted
TF_UNIT_F   := dv/tf/unit/fit/fit.f
TF_UNIT_DIR  = $(TF_SIM)/unit
TF_UNIT_BIN  = $(TF_UNIT_DIR)/fit/Vtb_tf_fit

$(TF_UNIT_BIN): $(TF_UNIT_F) $(shell grep -v '^+' $(TF_UNIT_F))
	@mkdir -p $(@D)
	@$(VERILATOR_SIM) -f $(TF_UNIT_F) --top-module tb_tf_fit --Mdir $(@D) -o $(@F) \
	    > $(@D).build.log 2>&1 || { tail -40 $(@D).build.log; echo "FAIL build $@"; exit 1; }

# The full candidate count runs in the four-state simulator. Verilator runs a
# tenth of it, with the counter saturation left to the other run, because the
# whole set takes about nine minutes there.
$(TF_UNIT_DIR)/fit.sim.log: FORCE
	@mkdir -p $(@D)
	@$(call sim_run,$(TF_UNIT_F),tb_tf_fit,$(SEED),+SEED=$(SEED),$@); $(verdict) "fit sim" $@ $$? "$(TF_KNOWN_FAIL)"

$(TF_UNIT_DIR)/fit.verilator.log: $(TF_UNIT_BIN) FORCE
	@mkdir -p $(TF_SIM)/coverage; rm -f $(TF_SIM)/coverage/unit.fit.dat
	@$(TF_UNIT_BIN) +SEED=$(SEED) +CANDS=20000 +SAT_REJECTS=2000 \
	  +verilator+coverage+file+$(TF_SIM)/coverage/unit.fit.dat > $@ 2>&1; $(verdict) "fit verilator" $@ $$? "$(TF_KNOWN_FAIL)"

tf-test-unit: $(TF_UNIT_DIR)/fit.sim.log $(TF_UNIT_DIR)/fit.verilator.log
	@$(summary) tf-test-unit $(addsuffix .verdict,$^)

# Rate test with the loop probe's clocks per step, in the four-state simulator
.PHONY: tf-loop
tf-loop: $(TF_SIM)/all.f
	@mkdir -p $(TF_SIM)/loop
	@$(call sim_run,$(TF_SIM)/all.f,tb_tf_top,$(SEED),+TEST=rate +SEED=$(SEED) +LOOP_STATS,$(TF_SIM)/loop/rate.log); \
	  status=$$?; grep -E '^(rate|loop):' $(TF_SIM)/loop/rate.log && exit $$status

# Rate test at seeds 1 to 5 with the loop probe's step dump, replayed through
# the slot loop and checked against the worst latency and hold-off measured
TF_REPLAY_DIR = $(TF_SIM)/replay

.PHONY: tf-replay
tf-replay: $(TF_SIM)/all.f
	@mkdir -p $(TF_REPLAY_DIR)
	@for seed in $(TF_SEEDS); do \
	  $(call sim_run,$(TF_SIM)/all.f,tb_tf_top,$$seed,+TEST=rate +SEED=$$seed +LOOP_DUMP=$(TF_REPLAY_DIR)/dump.$$seed.txt,$(TF_REPLAY_DIR)/rate.$$seed.log) \
	    || { tail -5 $(TF_REPLAY_DIR)/rate.$$seed.log; echo "FAIL tf-replay: rate at seed $$seed"; exit 1; }; \
	done
	python3 dv/tf/probe/replay.py --model cut --check 0 0 $(foreach seed,$(TF_SEEDS),$(seed)=$(TF_REPLAY_DIR)/dump.$(seed).txt)

# Target figures at seeds 1 to 5 in Verilator, outside CI, one line per seed
TF_SEEDS      := 1 2 3 4 5
TF_SEED_TESTS := rate_target efficiency efficiency_noise
TF_SEED_DIR    = $(TF_SIM)/seeds
TF_SEED_LOGS   = $(foreach seed,$(TF_SEEDS),$(foreach test,$(TF_SEED_TESTS),$(TF_SEED_DIR)/$(test).$(seed).log))
tf_figure      = sed -n 's/^$(1)/\1/p' $(2) | head -1

.PHONY: tf-seeds
$(TF_SEED_DIR)/%.log: $(TF_VERILATED) FORCE
	@mkdir -p $(@D); test=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	  $(TF_VERILATED) +TEST=$$test +SEED=$$seed > $@ 2>&1; $(verdict) "$$test seed $$seed" $@ $$? ""

tf-seeds: $(TF_SEED_LOGS)
	@for seed in $(TF_SEEDS); do \
	  rate=$(TF_SEED_DIR)/rate_target.$$seed.log; plain=$(TF_SEED_DIR)/efficiency.$$seed.log; \
	  noise=$(TF_SEED_DIR)/efficiency_noise.$$seed.log; failed=; \
	  for test in $(TF_SEED_TESTS); do \
	    grep -q '^PASS' $(TF_SEED_DIR)/$$test.$$seed.log.verdict || failed="$$failed $$test"; \
	  done; \
	  echo "seed $$seed: held off $$($(call tf_figure,rate: .*held off \([0-9.]*\) %.*,$$rate)) %," \
	    "backlog $$($(call tf_figure,rate: backlog \([0-9]*\) clocks.*,$$rate)) clocks," \
	    "worst latency $$($(call tf_figure,rate: latency .* worst \([0-9]*\) clocks.*,$$rate)) clocks," \
	    "$$($(call tf_figure,rate: .*clocks.* \([0-9.]*\) candidates per clock,$$rate)) candidates per clock," \
	    "$$($(call tf_figure,rate: longest run of track beats on consecutive clocks \([0-9]*\).*,$$rate)) track beats on consecutive clocks;" \
	    "found $$($(call tf_figure,efficiency: .* found$(comma) \([0-9.]*\) %.*,$$plain)) %" \
	    "($$($(call tf_figure,efficiency: \([0-9]* of [0-9]*\) generated.*,$$plain)))," \
	    "with noise $$($(call tf_figure,efficiency_noise: .* found$(comma) \([0-9.]*\) %.*,$$noise)) %" \
	    "($$($(call tf_figure,efficiency_noise: \([0-9]* of [0-9]*\) generated.*,$$noise)));" \
	    "found open, lost at reset $$($(call tf_figure,efficiency: .*values$(comma) \([0-9]*\) found open.*,$$plain))" \
	    "and $$($(call tf_figure,efficiency_noise: .*values$(comma) \([0-9]*\) found open.*,$$noise)) with noise," \
	    "lost with the ratios at zero $$($(call tf_figure,efficiency: .*zero$(comma) \([0-9]*\) found open.*,$$plain));" \
	    "$${failed:+failed:}$${failed:-every check passed}"; \
	done

# Verilator runs of the track finder, whose data its coverage merges
TF_COVERAGE_LOGS = $(filter %.verilator.log %.verilator.rand.log,$(TF_TOP_RUNS) $(TF_RANDOM_RUNS)) \
                   $(TF_UNIT_DIR)/fit.verilator.log

# Synthesis of the default build, or of one unit with UNIT=module, at 450 MHz
TF_SYN_ENV = SYN_TOP=$(or $(1),$(UNIT),$(TF_TOP)) SYN_FILES=$(TF_RTL_F) SYN_SDC=syn/ahs_tf_top.sdc SYN_CLOCKS=clk
TF_SYN_DIR = $(BUILD)/tf_synth/$(or $(UNIT),$(TF_TOP))

.PHONY: tf-synth tf-synth-unit
tf-synth-unit: tf-synth
tf-synth:
	@mkdir -p $(TF_SYN_DIR)
	$(TF_SYN_ENV) $(call synth_run,$(TF_SYN_DIR),$(TF_SYN_DIR)/synth.log) || (tail -40 $(TF_SYN_DIR)/synth.log; exit 1)
	@slack=$$(grep -m1 -Eo '^ *-?[0-9.]+ +slack' $(TF_SYN_DIR)/setup_clk.rpt | awk '{print $$1}'); \
	  [ -n "$$slack" ] || { echo "synth: no slack found for clk"; exit 1; }; \
	  echo "worst setup slack clk: $$slack ps"; \
	  echo "worst setup slack by unit, clk (ps):"; \
	  set -o pipefail; $(call unit_slack,$(TF_SYN_DIR)/endpoints_clk.rpt) || exit 1
	@grep -m1 -E '^ +[0-9]+ +[0-9.]+ cells' $(TF_SYN_DIR)/cells.rpt | awk '{print "cells:", $$1, "area:", $$2}'

# ----------------------------------------------------------------------------
# Track finder layout, equivalence and gate-level tests, outside CI
# ----------------------------------------------------------------------------
# The whole block stays far above the layout limit at the small end of the
# range, so each unit is laid out alone at that build, with its own
# parameters of the build. UNIT=module takes one unit.
TF_PNR_UNITS  := ahs_tf_slice_rx: ahs_tf_geom:LINKS=4 ahs_tf_hit_store:H=16 ahs_tf_seed_scan:H=16 \
                 ahs_tf_pair_enum:H=16,OUT_DEPTH=32 ahs_tf_fit: ahs_tf_track_out:OUT_DEPTH=32 \
                 ahs_tf_regs:LINKS=4,H=16,OUT_DEPTH=32
TF_PNR_DIR     = $(BUILD)/tf_pnr
TF_PNR_NAMES   = $(or $(UNIT),$(foreach entry,$(TF_PNR_UNITS),$(firstword $(subst :, ,$(entry)))))
tf_pnr_params  = $(subst $(comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(TF_PNR_UNITS))))
tf_pnr_final   = $(TF_PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

# Gate-level runs as top:test, on the netlist of make tf-synth
TF_GATE_RUNS  := tb_tf_top:random tb_tf_reset_x:reset_x
TF_GATE_DIR    = $(BUILD)/tf_gates
TF_GATE_NET    = $(BUILD)/tf_synth/$(TF_TOP)/$(TF_TOP).v

.PHONY: tf-pnr tf-equiv tf-gates

tf-pnr: $(addprefix tf-pnr-,$(TF_PNR_NAMES))
	@$(MAKE) --no-print-directory tf-equiv

tf-pnr-%:
	@mkdir -p $(TF_PNR_DIR)/$*/synth
	$(call TF_SYN_ENV,$*) $(call synth_run,$(TF_PNR_DIR)/$*/synth,$(TF_PNR_DIR)/$*/synth/synth.log,$(call tf_pnr_params,$*)) \
	  || (tail -40 $(TF_PNR_DIR)/$*/synth/synth.log; exit 1)
	@grep -Eo '[0-9]+ cells, [0-9]+ of them registers' $(TF_PNR_DIR)/$*/synth/synth.log | tail -1
	rm -rf $(TF_PNR_DIR)/$*/flow
	$(call pnr_run,$(TF_PNR_DIR)/$*/flow,$(TF_PNR_DIR)/$*/synth/$*.v,$(TF_PNR_DIR)/$*/flow.log,syn/tf/pnr/config.mk,AHS_TOP=$*) \
	  || (tail -40 $(abspath $(TF_PNR_DIR)/$*/flow.log); exit 1)
	python3 syn/pnr/check_layout.py $(TF_PNR_DIR)/$*/flow/reports/asap7/$*/base $(call tf_pnr_final,$*) clk

tf-equiv: $(addprefix tf-equiv-,$(TF_PNR_NAMES))

tf-equiv-%:
	@[ -f $(call tf_pnr_final,$*)/6_final.v ] || { echo "equiv: no routed netlist of $*, run make tf-pnr"; exit 1; }
	$(call equiv_run,$(TF_PNR_DIR)/$*/equiv,$(TF_PNR_DIR)/$*/synth/reference.v,$(call tf_pnr_final,$*)/6_final.v,$(TF_PNR_DIR)/$*/synth/stages,$(TF_PNR_DIR)/$*/equiv.log,$*,clk) \
	  && echo "equiv: routed netlist of $* equal to the RTL" \
	  || { tail -20 $(TF_PNR_DIR)/$*/equiv.log; echo "equiv: $* failed or undecided"; exit 1; }

# A netlist older than the RTL is synthesized again
$(TF_GATE_NET): $(TF_RTL_F) $(shell grep -v '^+' $(TF_RTL_F))
	$(MAKE) --no-print-directory tf-synth UNIT=

tf-gates: $(TF_GATE_NET)
	@mkdir -p $(TF_GATE_DIR)
	( echo +define+AHS_GATES; cat $(TF_TB_F); echo dv/tf/gates/tb_tf_reset_x.sv; echo $(TF_GATE_NET); \
	  printf '%s\n' $(CELL_MODELS) ) > $(TF_GATE_DIR)/gates.f
	@status=0; for entry in $(TF_GATE_RUNS); do \
	  IFS=: read -r top test <<< "$$entry"; log=$(TF_GATE_DIR)/$$test.log; \
	  $(call gate_run,$(TF_GATE_DIR)/gates.f,$$top,$(SEED),+TEST=$$test +SEED=$(SEED),$$log); \
	  if [ $$? -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' $$log; then echo "PASS gates $$test"; \
	  else echo "FAIL gates $$test ($$log)"; status=1; fi; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Hit buffer (ahs_cdb_top): lint, elaboration and synthesis
# ----------------------------------------------------------------------------
CDB_TOP         := ahs_cdb_top
CDB_RTL_F       := rtl/cdb/ahs_cdb.f
CDB_MACRO_PORTS := syn/macros/fakeregfile_128x64.v
CDB_END_BUILDS  := PAIRS=16 DEPTH=256 DEPTH=4096
CDB_BUILDS      := default $(CDB_END_BUILDS)

.PHONY: cdb-lint cdb-lint-format cdb-elab cdb-synth

cdb-lint: $(foreach build,$(CDB_BUILDS),cdb-lint-$(call tag,$(build))) cdb-lint-format

cdb-lint-%:
	@mkdir -p $(BUILD)/lint; log=$(BUILD)/lint/cdb_$*.log; \
	{ verilator --lint-only -Wall $(WAIVERS) -f $(CDB_RTL_F) $(CDB_MACRO_PORTS) --top-module $(CDB_TOP) \
	    $(call params,$(call untag,$*)) && \
	  slang -Irtl/include -Irtl/cdb/include $(filter-out +incdir%,$(shell cat $(CDB_RTL_F))) $(CDB_MACRO_PORTS) \
	    --top $(CDB_TOP) -Werror=default -q $(call params,$(call untag,$*)); } > $$log 2>&1 \
	  && echo "PASS lint cdb $(call untag,$*)" || { cat $$log; echo "FAIL lint cdb $(call untag,$*) ($$log)"; exit 1; }

cdb-lint-format:
	@for file in $(filter-out +incdir%,$(shell cat $(CDB_RTL_F))); do \
	  verible-verilog-format --indentation_spaces=4 --inplace=false $$file | diff -q $$file - > /dev/null \
	    || { echo "FAIL lint cdb format: $$file is not in the Verible format"; exit 1; }; \
	done; echo "PASS lint cdb format"

cdb-elab: $(foreach build,$(CDB_BUILDS),cdb-elab-$(call tag,$(build)))

cdb-elab-%: MACRO_PORTS = $(CDB_MACRO_PORTS)
cdb-elab-%:
	@mkdir -p $(BUILD)/elab; log=$(BUILD)/elab/cdb_$*.log; \
	$(call elab_run,$(CDB_TOP),$(CDB_RTL_F) $(call params,$(call untag,$*)),$$log) \
	  && echo "PASS elab cdb $(call untag,$*)" || { cat $$log; echo "FAIL elab cdb $(call untag,$*) ($$log)"; exit 1; }

# Synthesis of the default build, or of one unit with UNIT=module, at 125 MHz
CDB_SYN_ENV = SYN_TOP=$(or $(UNIT),$(CDB_TOP)) SYN_FILES=$(CDB_RTL_F) SYN_SDC=syn/ahs_cdb_top.sdc SYN_CLOCKS=clk
CDB_SYN_DIR = $(BUILD)/cdb_synth/$(or $(UNIT),$(CDB_TOP))

cdb-synth:
	@mkdir -p $(CDB_SYN_DIR)
	$(CDB_SYN_ENV) $(call synth_run,$(CDB_SYN_DIR),$(CDB_SYN_DIR)/synth.log) || (tail -40 $(CDB_SYN_DIR)/synth.log; exit 1)
	@slack=$$(grep -m1 -Eo '^ *-?[0-9.]+ +slack' $(CDB_SYN_DIR)/setup_clk.rpt | awk '{print $$1}'); \
	  [ -n "$$slack" ] || { echo "synth: no slack found for clk"; exit 1; }; \
	  echo "worst setup slack clk: $$slack ps"; \
	  echo "worst setup slack by unit, clk (ps):"; \
	  set -o pipefail; $(call unit_slack,$(CDB_SYN_DIR)/endpoints_clk.rpt) || exit 1
	@grep -m1 -E '^ +[0-9]+ +[0-9.]+ cells' $(CDB_SYN_DIR)/cells.rpt | awk '{print "cells:", $$1, "area:", $$2}'

# ----------------------------------------------------------------------------
# Hit buffer tests
# ----------------------------------------------------------------------------
CDB_SVA         := $(sort $(wildcard rtl/cdb/sva/*.sv))
CDB_TB_F        := dv/cdb/tb/tb.f
CDB_MACRO_MODEL := dv/models/fakeregfile_128x64.v

# Top-level tests of the hit buffer, run in both simulators
CDB_TESTS := regs smoke triggered triggerless overload_triggerless overload_triggered overload_triggered_busy \
             expiry settings enable_wait enable_traffic pair_enable buffer_full ts_reset keepalive \
             latency_write_due ts_reset_keepalive races reset reset_eoc_kept corners

# Every test runs again from a random start state of the design in Verilator,
# and these also in the four-state simulator
CDB_RANDOM_TESTS := smoke triggered ts_reset reset corners

# Tests run at every end build in both simulators, and as build:test the
# saturated link at FRAME_MAX 1 with the deepest buffer
CDB_END_TESTS := triggered corners
CDB_END_EXTRA := DEPTH=4096:expiry

# Failing tests kept in the suite; each one is listed in the README, as test,
# test:simulator or, at an end build, test:build. overload_triggered_busy
# misses the Overload target's frames of FRAME_MAX hits back to back at the
# reset AGE_LIMIT, and checks nothing else.
CDB_KNOWN_FAIL := overload_triggered_busy

CDB_SIM       = $(BUILD)/cdb
CDB_SOURCES   = $(shell cat $(CDB_RTL_F) $(CDB_TB_F) | grep -v '^+') $(CDB_SVA) $(CDB_MACRO_MODEL) \
                $(wildcard dv/cdb/tests/*.svh)
CDB_VERILATED = $(CDB_SIM)/verilator/Vtb_cdb_top
CDB_END_DIR   = $(CDB_SIM)/ends
CDB_END_BINS  = $(foreach build,$(CDB_END_BUILDS),$(CDB_END_DIR)/$(call tag,$(build))/Vtb_cdb_top)

.PHONY: cdb-test cdb-test-top cdb-test-random cdb-test-ends cdb-test-header cdb-test-builds

CDB_LIST = ( cat $(CDB_RTL_F); echo $(CDB_MACRO_MODEL); printf '%s\n' $(CDB_SVA); cat $(CDB_TB_F) )

$(CDB_SIM)/all.f: $(CDB_RTL_F) $(CDB_TB_F) $(CDB_SVA)
	@mkdir -p $(@D)
	@$(CDB_LIST) > $@

$(CDB_VERILATED): $(CDB_RTL_F) $(CDB_TB_F) $(CDB_SOURCES)
	@mkdir -p $(@D); $(CDB_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f --top-module tb_cdb_top --Mdir $(@D) -o $(@F) \
	    > $(CDB_SIM)/verilator.build.log 2>&1 || { tail -40 $(CDB_SIM)/verilator.build.log; echo "FAIL build $@"; exit 1; }

# One Verilator binary per end build, in a folder named after the build
$(CDB_END_DIR)/%/Vtb_cdb_top: $(CDB_RTL_F) $(CDB_TB_F) $(CDB_SOURCES)
	@mkdir -p $(@D); $(CDB_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f -G$(call untag,$*) --top-module tb_cdb_top --Mdir $(@D) -o $(@F) \
	    > $(@D).build.log 2>&1 || { tail -40 $(@D).build.log; echo "FAIL build $@"; exit 1; }

cdb-test-builds: $(CDB_VERILATED) $(CDB_END_BINS)

cdb-test: cdb-test-header cdb-test-top cdb-test-random cdb-test-ends cdb-test-unit

# Unit testbenches of the EoC reader with the trigger unit, and of the buffer
# with its RAM wrapper and the framer, in both simulators
CDB_UNITS := cdb_read:dv/cdb/unit/read/read.f:tb_cdb_read cdb_buffer:dv/cdb/unit/buffer/buffer.f:tb_cdb_buffer
$(foreach unit,$(CDB_UNITS),$(eval $(call unit_rules,$(call unit_field,$(unit),1),$(call unit_field,$(unit),2),$(call unit_field,$(unit),3))))
CDB_UNIT_RUNS = $(foreach unit,$(CDB_UNITS),$(BUILD)/unit/$(call unit_field,$(unit),1).sim.log \
                                            $(BUILD)/unit/$(call unit_field,$(unit),1).verilator.log)

.PHONY: cdb-test-unit
cdb-test-unit: $(CDB_UNIT_RUNS)
	@$(summary) cdb-test-unit $(addsuffix .verdict,$^)

CDB_LOGS        = $(CDB_SIM)/sim/logs
CDB_TOP_RUNS    = $(foreach test,$(CDB_TESTS),$(CDB_LOGS)/$(test).verilator.log $(CDB_LOGS)/$(test).sim.log)
CDB_RANDOM_RUNS = $(foreach test,$(CDB_TESTS),$(CDB_LOGS)/$(test).verilator.rand.log) \
                  $(foreach test,$(CDB_RANDOM_TESTS),$(CDB_LOGS)/$(test).sim.rand.log)

$(eval $(call run_rules,$(CDB_LOGS),$(CDB_VERILATED),$(CDB_SIM)/all.f,tb_cdb_top,$(CDB_TOP),$(CDB_SIM)/coverage,$(CDB_KNOWN_FAIL)))

cdb-test-top: $(CDB_TOP_RUNS)
	@$(summary) cdb-test-top $(addsuffix .verdict,$^)

cdb-test-random: $(CDB_RANDOM_RUNS)
	@$(summary) cdb-test-random $(addsuffix .verdict,$^)

# End-build runs in both simulators: $(call cdb_end_rules,BUILD_TAG)
define cdb_end_rules
$(CDB_END_DIR)/%.$(1).verilator.log: $(CDB_END_DIR)/$(1)/Vtb_cdb_top FORCE
	@$$< +TEST=$$* +SEED=$$(SEED) +verilator+coverage+file+$$(basename $$@).dat > $$@ 2>&1; \
	  $$(verdict) "$$* $(call untag,$(1)) verilator" $$@ $$$$? "$$(CDB_KNOWN_FAIL)"

$(CDB_END_DIR)/%.$(1).sim.log: $(CDB_SIM)/all.f FORCE
	@mkdir -p $$(@D)
	@$$(call sim_run,$(CDB_SIM)/all.f,tb_cdb_top,$$(SEED),-G$(call untag,$(1)) +TEST=$$* +SEED=$$(SEED),$$@); \
	  $$(verdict) "$$* $(call untag,$(1)) sim" $$@ $$$$? "$$(CDB_KNOWN_FAIL)"
endef

$(foreach build,$(CDB_END_BUILDS),$(eval $(call cdb_end_rules,$(call tag,$(build)))))
CDB_END_RUNS = $(foreach build,$(CDB_END_BUILDS),$(foreach test,$(CDB_END_TESTS),$(foreach sim,sim verilator,\
                 $(CDB_END_DIR)/$(test).$(call tag,$(build)).$(sim).log))) \
               $(foreach entry,$(CDB_END_EXTRA),$(foreach sim,sim verilator,\
                 $(CDB_END_DIR)/$(word 2,$(subst :, ,$(entry))).$(call tag,$(word 1,$(subst :, ,$(entry)))).$(sim).log))

cdb-test-ends: $(CDB_END_RUNS)
	@$(summary) cdb-test-ends $(addsuffix .verdict,$^)

# Register header against the offsets and values that the testbench uses
cdb-test-header:
	@mkdir -p $(BUILD)/cdb/header
	gcc -Iinclude dv/cdb/tb/regs_c.c -o $(BUILD)/cdb/header/regs_c
	$(BUILD)/cdb/header/regs_c > $(BUILD)/cdb/header/c.txt
	$(call sim_run,dv/cdb/tb/regs.f,regs_sv,$(SEED),,$(BUILD)/cdb/header/sv.log)
	grep -E '^[A-Z][A-Z0-9_]+ +[0-9]+$$' $(BUILD)/cdb/header/sv.log > $(BUILD)/cdb/header/sv.txt
	diff $(BUILD)/cdb/header/c.txt $(BUILD)/cdb/header/sv.txt
	@echo "cdb header: $$(wc -l < $(BUILD)/cdb/header/c.txt) values agree"

# ----------------------------------------------------------------------------
# Chained test: the sorter's slices into the track finder
# ----------------------------------------------------------------------------
CHAIN_F          := dv/chain/chain.f
CHAIN_TESTS      := chain chain_bp chain_reset chain_reset_sorter chain_reset_link

# These also run from a random start state of the design
CHAIN_RANDOM_TESTS := chain chain_reset

# Failing tests kept in the suite; each one is listed in the README
CHAIN_KNOWN_FAIL :=

CHAIN_SIM        = $(BUILD)/chain
CHAIN_INCLUDES   := dv/chain/ahs_chain_sorter.svh
CHAIN_SOURCES    = $(shell cat $(RTL_F) $(TF_RTL_F) $(CHAIN_F) | grep -v '^+') $(SVA) $(TF_SVA) $(MACRO_MODEL) \
                   $(CHAIN_INCLUDES)
CHAIN_VERILATED  = $(CHAIN_SIM)/verilator/Vtb_chain

.PHONY: chain-test

# Both RTL lists name the reset synchronizer and the dual-clock RAM, so every
# line is kept once.
CHAIN_LIST = ( cat $(RTL_F) $(TF_RTL_F); echo $(MACRO_MODEL); printf '%s\n' $(SVA) $(TF_SVA); cat $(CHAIN_F) ) \
             | awk '!seen[$$0]++'

$(CHAIN_SIM)/all.f: $(RTL_F) $(TF_RTL_F) $(SVA) $(TF_SVA) $(CHAIN_F)
	@mkdir -p $(@D)
	@$(CHAIN_LIST) > $@

$(CHAIN_VERILATED): $(RTL_F) $(TF_RTL_F) $(CHAIN_F) $(CHAIN_SOURCES)
	@mkdir -p $(@D); $(CHAIN_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f --top-module tb_chain --Mdir $(@D) -o $(@F) \
	    > $(CHAIN_SIM)/verilator.build.log 2>&1 || { tail -40 $(CHAIN_SIM)/verilator.build.log; echo "FAIL build $@"; exit 1; }

CHAIN_LOGS = $(CHAIN_SIM)/sim/logs
CHAIN_RUNS = $(foreach test,$(CHAIN_TESTS),$(CHAIN_LOGS)/$(test).verilator.log $(CHAIN_LOGS)/$(test).sim.log) \
             $(foreach test,$(CHAIN_RANDOM_TESTS),$(CHAIN_LOGS)/$(test).verilator.rand.log $(CHAIN_LOGS)/$(test).sim.rand.log)

$(eval $(call run_rules,$(CHAIN_LOGS),$(CHAIN_VERILATED),$(CHAIN_SIM)/all.f,tb_chain,$(TF_TOP),$(CHAIN_SIM)/coverage,$(CHAIN_KNOWN_FAIL)))

chain-test: $(CHAIN_RUNS)
	@$(summary) chain-test $(addsuffix .verdict,$^)

# ----------------------------------------------------------------------------
# Chained test: hit buffers feeding the sorter's links
# ----------------------------------------------------------------------------
CHAIN_CDB_F      := dv/chain/chain_cdb.f
CHAIN_CDB_TESTS  := chain_cdb chain_cdb_trig chain_cdb_ts_reset chain_cdb_trig_ts_reset

# This one also runs from a random start state of the hit buffers
CHAIN_CDB_RANDOM_TESTS := chain_cdb

# Failing tests kept in the suite; each one is listed in the README
CHAIN_CDB_KNOWN_FAIL :=

CHAIN_CDB_SIM       = $(BUILD)/chain_cdb
CHAIN_CDB_SOURCES   = $(shell cat $(RTL_F) $(CDB_RTL_F) $(CHAIN_CDB_F) | grep -v '^+') $(SVA) $(CDB_SVA) \
                      $(MACRO_MODEL) $(CDB_MACRO_MODEL) $(CHAIN_INCLUDES)
CHAIN_CDB_VERILATED = $(CHAIN_CDB_SIM)/verilator/Vtb_chain_cdb

.PHONY: chain-cdb-test

# Both RTL lists name the reset synchronizer, the RAM and the APB slave, so
# every line is kept once.
CHAIN_CDB_LIST = ( cat $(RTL_F) $(CDB_RTL_F); echo $(MACRO_MODEL); echo $(CDB_MACRO_MODEL); \
                   printf '%s\n' $(SVA) $(CDB_SVA); cat $(CHAIN_CDB_F) ) | awk '!seen[$$0]++'

$(CHAIN_CDB_SIM)/all.f: $(RTL_F) $(CDB_RTL_F) $(SVA) $(CDB_SVA) $(CHAIN_CDB_F)
	@mkdir -p $(@D)
	@$(CHAIN_CDB_LIST) > $@

$(CHAIN_CDB_VERILATED): $(RTL_F) $(CDB_RTL_F) $(CHAIN_CDB_F) $(CHAIN_CDB_SOURCES)
	@mkdir -p $(@D); $(CHAIN_CDB_LIST) > $(@D).f
	@$(VERILATOR_SIM) -f $(@D).f --top-module tb_chain_cdb --Mdir $(@D) -o $(@F) \
	    > $(CHAIN_CDB_SIM)/verilator.build.log 2>&1 \
	  || { tail -40 $(CHAIN_CDB_SIM)/verilator.build.log; echo "FAIL build $@"; exit 1; }

CHAIN_CDB_LOGS = $(CHAIN_CDB_SIM)/sim/logs
CHAIN_CDB_RUNS = $(foreach test,$(CHAIN_CDB_TESTS),$(CHAIN_CDB_LOGS)/$(test).verilator.log \
                   $(CHAIN_CDB_LOGS)/$(test).sim.log) \
                 $(foreach test,$(CHAIN_CDB_RANDOM_TESTS),$(CHAIN_CDB_LOGS)/$(test).verilator.rand.log \
                   $(CHAIN_CDB_LOGS)/$(test).sim.rand.log)

$(eval $(call run_rules,$(CHAIN_CDB_LOGS),$(CHAIN_CDB_VERILATED),$(CHAIN_CDB_SIM)/all.f,tb_chain_cdb,$(CDB_TOP),$(CHAIN_CDB_SIM)/coverage,$(CHAIN_CDB_KNOWN_FAIL)))

chain-cdb-test: $(CHAIN_CDB_RUNS)
	@$(summary) chain-cdb-test $(addsuffix .verdict,$^)

# Every Verilator model of make test, so that make starts the long builds first
test-builds: $(BUILD)/sim/verilator/Vtb_top $(TF_VERILATED) $(TF_END_BINS) $(CHAIN_VERILATED) $(TF_UNIT_BIN) $(UNIT_BINS) \
             $(CDB_VERILATED) $(CDB_END_BINS) $(CHAIN_CDB_VERILATED)

# ----------------------------------------------------------------------------
# Coverage of the RTL from the Verilator runs of make test
# ----------------------------------------------------------------------------
# Each run's data must exist and be newer than the binary that wrote it. A
# known failing test may leave none.
VERILATED_TOP  = $(BUILD)/sim/verilator/Vtb_top
COVERAGE_RUNS  = $(foreach test,$(TESTS),$(test):$(VERILATED_TOP) $(test).rand:$(VERILATED_TOP)) \
                 $(foreach unit,$(UNITS),$(call unit_run,$(subst :, ,$(unit))))
unit_run       = unit.$(word 1,$(1)):$(BUILD)/unit/$(word 1,$(1))/V$(word 3,$(1))

coverage: tf-coverage $(filter %.verilator.log %.verilator.rand.log,$(TOP_RUNS) $(RANDOM_RUNS) $(UNIT_RUNS))
	@status=0; data=(); \
	for run in $(COVERAGE_RUNS); do \
	  IFS=: read -r name binary <<< "$$run"; file=$(COVERAGE_DIR)/$$name.dat; \
	  if [ -s $$file ] && [ $$file -nt $$binary ]; then data+=($$file); \
	  elif [[ " $(KNOWN_FAIL) " == *" $${name%.rand} "* || " $(KNOWN_FAIL) " == *" $${name%.rand}:verilator "* ]]; then \
	    echo "coverage: no data from known issue $$name"; \
	  else echo "coverage: no current data from run $$name ($$file); run make test first"; status=1; fi; \
	done; [ $$status -eq 0 ] || exit 1; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat "$${data[@]}" > $(COVERAGE_DIR)/merge.log 2>&1 \
	  || { cat $(COVERAGE_DIR)/merge.log; exit 1; }; \
	echo "coverage: merged $${#data[@]} runs"; \
	python3 dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --exclusions dv/coverage/exclusions.tsv \
	  --out $(COVERAGE_DIR) --runs "$${data[@]}"

# The track finder's figure counts rtl/tf alone, from the Verilator runs of
# make tf-test, with its own exclusions.
TF_COVERAGE_DIR  = $(TF_SIM)/coverage
TF_COVERAGE_RUNS = $(foreach test,$(TF_TESTS),$(test):$(TF_VERILATED) $(test).rand:$(TF_VERILATED)) \
                   unit.fit:$(TF_UNIT_BIN)

.PHONY: tf-coverage
tf-coverage: $(TF_COVERAGE_LOGS)
	@status=0; data=(); \
	for run in $(TF_COVERAGE_RUNS); do \
	  IFS=: read -r name binary <<< "$$run"; file=$(TF_COVERAGE_DIR)/$$name.dat; \
	  if [ -s $$file ] && [ $$file -nt $$binary ]; then data+=($$file); \
	  elif [[ " $(TF_KNOWN_FAIL) " == *" $${name%.rand} "* || " $(TF_KNOWN_FAIL) " == *" $${name%.rand}:verilator "* ]]; then \
	    echo "coverage: no data from known issue $$name"; \
	  else echo "coverage: no current data from run $$name ($$file); run make tf-test first"; status=1; fi; \
	done; [ $$status -eq 0 ] || exit 1; \
	verilator_coverage --write $(TF_COVERAGE_DIR)/merged.dat "$${data[@]}" > $(TF_COVERAGE_DIR)/merge.log 2>&1 \
	  || { cat $(TF_COVERAGE_DIR)/merge.log; exit 1; }; \
	echo "coverage: track finder, merged $${#data[@]} runs"; \
	python3 dv/coverage/report.py $(TF_COVERAGE_DIR)/merged.dat --rtl rtl/tf --label "track finder" \
	  --exclusions dv/coverage/tf_exclusions.tsv --out $(TF_COVERAGE_DIR)/report --runs "$${data[@]}"

# ----------------------------------------------------------------------------
# Mutants: deliberate test bugs in copies of rtl/, table in dv/mutants
# ----------------------------------------------------------------------------
# Survivors still without a killing test; each one is listed in the README
KNOWN_SURVIVORS :=

# Rows proved equivalent go first, because their proofs are the longest runs
MUTANT_IDS  := $(shell awk -F'\t' '$$1 ~ /^[[:alnum:]]/ { print ($$7 != "equiv"), $$1 }' dv/mutants/mutants.tsv \
                 | sort -s -k1,1n | cut -d' ' -f2)
MUTANT_RUNS  = $(foreach id,$(or $(MUTANTS),$(MUTANT_IDS)),$(BUILD)/mutants/$(id).verdict)

mutants: $(MUTANT_RUNS)
	@bash dv/mutants/run.sh summary $^

$(BUILD)/mutants/%.verdict: FORCE
	@KNOWN_SURVIVORS="$(KNOWN_SURVIVORS)" bash dv/mutants/run.sh $(BUILD)/mutants $*

# One mutant's test in the simulator; run.sh calls it inside the copy
mutant-test: $(BUILD)/sim/all.f $(TF_SIM)/all.f $(CDB_SIM)/all.f
	@test=$(MUTANT_TEST); case "$(MUTANT_TEST)" in \
	  unit:*) name=$${MUTANT_TEST#unit:}; \
	          entry=$$(tr ' ' '\n' <<< "$(UNITS)" | grep "^$$name:"); \
	          IFS=: read -r name list top <<< "$$entry";; \
	  tf:*)   list=$(TF_SIM)/all.f; top=tb_tf_top; test=$${MUTANT_TEST#tf:};; \
	  cdb:*)  list=$(CDB_SIM)/all.f; top=tb_cdb_top; test=$${MUTANT_TEST#cdb:};; \
	  tfunit:*) name=$${MUTANT_TEST#tfunit:}; list=dv/tf/unit/$$name/$$name.f; top=tb_tf_$$name;; \
	  *)      list=$(BUILD)/sim/all.f; top=tb_top;; \
	esac; \
	$(call sim_elab,$$list,$$top,$(BUILD)/mutant.elab.log) || { echo MUTANT-BUILD-ERROR; exit 1; }; \
	$(call sim_run,$$list,$$top,$(SEED),+TEST=$$test +SEED=$(SEED),$(BUILD)/mutant.log); status=$$?; \
	tail -2 $(BUILD)/mutant.log; \
	[ $$status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' $(BUILD)/mutant.log

# ----------------------------------------------------------------------------
# Formal proofs on the formal build, scripts and checkers in formal/
# ----------------------------------------------------------------------------
FORMAL_PROOFS := store:fill store:count store:progress router_track:formal_build router_track:two_lanes \
                 xing_reset:single xing_reset:overlap xing_reset:settle sort_core:accounting \
                 sort_core:reach seq:time seq:read seq:control stat:step \
                 tf_output:credits tf_output:order tf_output:progress tf_output:progress_reach \
                 tf_output:reach \
                 tf_pairs:exactly_once tf_pairs:reach tf_scan:exactly_once tf_scan:reach \
                 tf_slots:ownership tf_slots:reach

# The longest proofs start first, so that none of them is left to run alone
FORMAL_FIRST := sort_core:accounting seq:time sort_core:reach seq:control store:count
FORMAL_RUNS   = $(foreach proof,$(filter $(FORMAL_PROOFS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS)),\
                  $(BUILD)/formal/$(subst :,.,$(proof)).verdict)

.PHONY: formal
formal: $(FORMAL_RUNS)
	@$(summary) formal $^

$(BUILD)/formal/%.verdict: FORCE
	@bash formal/run.sh $(BUILD)/formal $(subst .,:,$*)

# ----------------------------------------------------------------------------
# Synthesis of the default build at ASAP7
# ----------------------------------------------------------------------------
FLOW_CORES ?= 4

synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(BUILD)/synth,$(BUILD)/synth/synth.log) || (tail -40 $(BUILD)/synth/synth.log; exit 1)
	@for clock in sort_clk link_clk; do \
	  slack=$$(grep -m1 -Eo '^ *-?[0-9.]+ +slack' $(BUILD)/synth/setup_$$clock.rpt | awk '{print $$1}'); \
	  [ -n "$$slack" ] || { echo "synth: no slack found for $$clock"; exit 1; }; \
	  echo "worst setup slack $$clock: $$slack ps"; \
	  echo "worst setup slack by unit, $$clock (ps):"; \
	  set -o pipefail; $(call unit_slack,$(BUILD)/synth/endpoints_$$clock.rpt) || exit 1; \
	done
	@grep -m1 -E '^ +[0-9]+ +[0-9.]+ cells' $(BUILD)/synth/cells.rpt | awk '{print "cells:", $$1, "area:", $$2}'
	@grep -Eo '[0-9]+ cells, [0-9]+ of them registers' $(BUILD)/synth/synth.log | tail -1

# ----------------------------------------------------------------------------
# Layout of the product range's small end, whole, at both corners
# ----------------------------------------------------------------------------
PNR_BUILD := LINKS=4 BUCKETS=64 SLOTS=16
PNR_DIR    = $(BUILD)/pnr
PNR_FINAL  = $(PNR_DIR)/flow/results/asap7/ahs_top/base

pnr:
	@mkdir -p $(PNR_DIR)/synth
	$(call synth_run,$(PNR_DIR)/synth,$(PNR_DIR)/synth/synth.log,$(PNR_BUILD)) \
	  || (tail -40 $(PNR_DIR)/synth/synth.log; exit 1)
	@grep -Eo '[0-9]+ cells, [0-9]+ of them registers' $(PNR_DIR)/synth/synth.log | tail -1
	rm -rf $(PNR_DIR)/flow
	$(call pnr_run,$(PNR_DIR)/flow,$(PNR_DIR)/synth/ahs_top.v,$(PNR_DIR)/flow.log) \
	  || (tail -40 $(PNR_DIR)/flow.log; exit 1)
	python3 syn/pnr/check_layout.py $(PNR_DIR)/flow/reports/asap7/ahs_top/base $(PNR_FINAL)
	$(MAKE) --no-print-directory equiv

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist with the RTL of the same build
# ----------------------------------------------------------------------------
equiv:
	@[ -f $(PNR_FINAL)/6_final.v ] || { echo "equiv: no routed netlist, run make pnr"; exit 1; }
	$(call equiv_run,$(PNR_DIR)/equiv,$(PNR_DIR)/synth/reference.v,$(PNR_FINAL)/6_final.v,$(PNR_DIR)/synth/stages,$(PNR_DIR)/equiv.log) \
	  && echo "equiv: routed netlist equal to the RTL" \
	  || { tail -20 $(PNR_DIR)/equiv.log; echo "equiv: failed or undecided"; exit 1; }

# ----------------------------------------------------------------------------
# Gate-level tests of the synthesized default build
# ----------------------------------------------------------------------------
# The cell models come last, because their timescale would otherwise carry
# over into the testbench files.
GATE_TESTS := uc1 reset_x:link_first reset_x:sort_first

gates:
	@[ -f $(BUILD)/synth/ahs_top.v ] || $(MAKE) --no-print-directory synth
	@mkdir -p $(BUILD)/gates
	( echo +define+AHS_GATES; cat $(TB_F); echo $(MACRO_MODEL); echo $(BUILD)/synth/ahs_top.v; \
	  printf '%s\n' $(CELL_MODELS) ) > $(BUILD)/gates/gates.f
	@status=0; for entry in $(GATE_TESTS); do \
	  IFS=: read -r test order <<< "$$entry"; \
	  log=$(BUILD)/gates/$$test$${order:+.$$order}.log; \
	  $(call gate_run,$(BUILD)/gates/gates.f,tb_top,$(SEED),+TEST=$$test +SEED=$(SEED) $${order:++RESET_ORDER=$$order},$$log); \
	  if [ $$? -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' $$log; then echo "PASS gates $$entry"; \
	  else echo "FAIL gates $$entry ($$log)"; status=1; fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
