# ============================================================================
# config.mk : layout of the sorter on ASAP7
# ============================================================================
# AHS_ROOT (the repository) and AHS_NETLIST (the synthesized netlist) are
# given by the Makefile.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME         = ahs_top
export DESIGN_NICKNAME     = ahs_top
export PLATFORM            = asap7

export VERILOG_FILES       = $(AHS_NETLIST)
export SYNTH_NETLIST_FILES = $(AHS_NETLIST)
export SDC_FILE            = $(AHS_ROOT)/syn/ahs_top.sdc

# ----------------------------------------------------------------------------
# Bucket bank macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY     = fakeram.*
export MACRO_PLACE_HALO    = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.55

# ----------------------------------------------------------------------------
# Timing repair and reports
# ----------------------------------------------------------------------------
export TNS_END_PERCENT     = 100
export HOLD_SLACK_MARGIN   = 10
export POST_FINAL_REPORT_TCL = $(AHS_ROOT)/syn/pnr/final_checks.tcl
