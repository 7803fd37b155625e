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
# Synthesis at ASAP7: $(call synth_run,OUT,LOG,PARAMETERS)
# ----------------------------------------------------------------------------
synth_run = NUM_CORES=$(FLOW_CORES) $(SYNTHESIS) tools/synth.tcl $(1) $(3) > $(2) 2>&1

# ----------------------------------------------------------------------------
# Layout under the OpenROAD flow scripts:
# $(call pnr_run,WORK,NETLIST,LOG,CONFIG,VARIABLES)
# ----------------------------------------------------------------------------
# CONFIG defaults to the sorter's; VARIABLES go to the flow's make as given.
LAYOUT      ?= laypnr
EQUIVALENCE ?= eqcheck

pnr_run = mkdir -p $(1) && cd $(1) && env -u MAKEFLAGS -u MAKEOVERRIDES -u MAKELEVEL \
          make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(or $(4),syn/pnr/config.mk) \
          AHS_ROOT=$(CURDIR) AHS_NETLIST=$(abspath $(2)) NUM_CORES=$(FLOW_CORES) $(5) \
          OPENROAD_EXE=$$(command -v $(LAYOUT)) > $(abspath $(3)) 2>&1

# ----------------------------------------------------------------------------
# Equivalence of a netlist with the RTL:
# $(call equiv_run,DIR,REFERENCE,NETLIST,HINTS,LOG,TOP,CLOCKS)
# ----------------------------------------------------------------------------
# The checker refuses inputs in its own folder and paths through links, so
# the inputs are copied one folder below DIR. TOP and CLOCKS default to the
# sorter's. The control rule is on for a single clock and off for several,
# and glitches and crossings then go unchecked. It runs in a subshell, so
# that the caller's relative paths still hold after it fails.
equiv_clocks = $(or $(strip $(1)),link_clk sort_clk)

equiv_run = ( rm -rf $(1) && mkdir -p $(1)/in && \
              cp $(2) $(2).boxes $(3) $(1)/in/ && cp -r $(4) $(1)/in/hints && \
              sed -e 's|@REFERENCE@|in/$(notdir $(2))|g' -e 's|@NETLIST@|in/$(notdir $(3))|g' \
                  -e 's|@LIB_DIR@|$(FLOW_HOME)/platforms/asap7/lib/NLDM|g' \
                  -e 's|@TOP@|$(or $(6),ahs_top)|g' \
                  -e 's|@CLOCKS@|$(shell echo $(call equiv_clocks,$(7)) | sed 's/ /, /g')|g' \
                  -e 's|@CONTROL_RULE@|$(if $(word 2,$(call equiv_clocks,$(7))),off,on)|g' \
                  tools/eqcheck.yaml > $(1)/job.yaml && \
              cd $(1) && $(EQUIVALENCE) --config job.yaml > $(abspath $(5)) 2>&1 )

# ----------------------------------------------------------------------------
# Gate-level simulation with the ASAP7 cell models, timing checks off
# ----------------------------------------------------------------------------
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)

gate_run = $(SIMULATOR) sim --timescale 1ps/1ps -nospecify -f $(1) --top $(2) --seed $(3) $(4) > $(5) 2>&1

# ----------------------------------------------------------------------------
# Worst setup slack by unit from the endpoint reports of synth.tcl
# ----------------------------------------------------------------------------
# Link and bank instances are folded into one row each.
unit_slack = awk '/^Endpoint / { \
      point = $$2; sub(/,$$/, "", point); slack = $$4; sub(/,$$/, "", slack); \
      count = split(point, part, "."); unit = ""; \
      for (i = 1; i <= count; i++) { unit = unit (unit == "" ? "" : ".") part[i]; if (part[i] ~ /^u_/) break } \
      if (i > count) unit = "top"; \
      gsub(/\[[0-9]+\]/, "[*]", unit); \
      if (!(unit in worst) || slack + 0 < worst[unit]) worst[unit] = slack + 0; seen++ } \
    END { if (!seen) { print "no endpoints in " FILENAME; exit 1 } \
          for (unit in worst) printf "%-28s %10.1f\n", unit, worst[unit] }' $(1) | sort -k2 -g
