# ============================================================================
# config.mk : layout of one track finder unit on ASAP7
# ============================================================================
# AHS_ROOT, AHS_NETLIST and AHS_TOP (the unit's module) are given by the
# Makefile.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME         = $(AHS_TOP)
export DESIGN_NICKNAME     = $(AHS_TOP)
export PLATFORM            = asap7

export VERILOG_FILES       = $(AHS_NETLIST)
export SYNTH_NETLIST_FILES = $(AHS_NETLIST)
export SDC_FILE            = $(AHS_ROOT)/syn/ahs_tf_top.sdc

# ----------------------------------------------------------------------------
# Slow and fast corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

# At the layout build the hit store and the seed scan have 7,597 and 6,962
# pins, more than two layers hold at every second track, so pins take every
# track of four layers.
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair and reports
# ----------------------------------------------------------------------------
export TNS_END_PERCENT     = 100
export HOLD_SLACK_MARGIN   = 10
export POST_FINAL_REPORT_TCL = $(AHS_ROOT)/syn/pnr/final_checks.tcl
