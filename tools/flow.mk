# ============================================================================
# flow.mk : simulator, synthesis and equivalence commands
# ============================================================================
# Included by the Makefile. Everything that names a vendor tool stays here.

SIMULATOR  ?= poppy
SYNTHESIS  ?= gatesyn

# ----------------------------------------------------------------------------
# Simulation: $(call sim_run,FILELIST,TOP,SEED,EXTRA,LOG)
# ----------------------------------------------------------------------------
sim_run = $(SIMULATOR) sim --timescale 1ps/1ps -f $(1) --top $(2) --seed $(3) $(4) > $(5) 2>&1

# command prefix for the regression script, which appends the seed
sim_cmd = $(SIMULATOR) sim --timescale 1ps/1ps -f $(1) --top $(2) --seed

# compile only, for telling a build error from a failing run
sim_elab = $(SIMULATOR) elab --timescale 1ps/1ps -f $(1) --top $(2) > $(3) 2>&1

# the same, from a random start state of module $(3) drawn with seed $(4)
sim_cmd_random = $(SIMULATOR) sim --timescale 1ps/1ps -f $(1) --top $(2) \
                 --two-state=random:$(4) --two-state-module $(3) --seed

# ----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab_run = $(SYNTHESIS) lint --top $(1) --rules chip --no-latches \
           --ours $(MACRO_PORTS) --empty-blackboxes -f $(2) > $(3) 2>&1

# ----------------------------------------------------------------------------
# Synthesis of the full default build at ASAP7
# ----------------------------------------------------------------------------
synth_run = $(SYNTHESIS) tools/synth.tcl $(1) > $(2) 2>&1
