# ============================================================================
# ahs_top.sdc : clocks and port budgets of the sorter
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks (ps)
# ----------------------------------------------------------------------------
set sort_period 2222
set link_period 8000

create_clock -name sort_clk -period $sort_period [get_ports sort_clk]
create_clock -name link_clk -period $link_period [get_ports link_clk]

# ----------------------------------------------------------------------------
# Clock uncertainty and transition (ps)
# ----------------------------------------------------------------------------
# Setup uncertainty is the period jitter of the source plus the skew that the
# clock tree leaves. The link word clock comes from the PHY and gets twice the
# jitter of the on-chip sort clock. The values stay after the tree is built,
# where the skew share covers variation of the tree, because no derate is set.
set sort_jitter 50
set link_jitter 100
set tree_skew   50

set_clock_uncertainty -setup [expr {$sort_jitter + $tree_skew}] [get_clocks sort_clk]
set_clock_uncertainty -setup [expr {$link_jitter + $tree_skew}] [get_clocks link_clk]

# Hold is timed only once the tree is built, when its skew is already in the
# clock arrivals and jitter cannot part the two edges of the check, so hold
# keeps 20 ps for tree variation that the flow does not derate.
set tree_variation 20

set_clock_uncertainty -hold $tree_variation [get_clocks {sort_clk link_clk}]

# Slew at the register clock pins that the tree is built to at the slow
# corner. It holds for ideal clocks only, and once the clocks are propagated
# after the tree is built the computed slews replace it.
set_clock_transition 40 [get_clocks {sort_clk link_clk}]

# Slew at the clock ports, where the propagated tree starts.
set_input_transition 40 [get_ports {sort_clk link_clk}]

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------
# Paths between the domains go through gray-coded pointers, toggles and data
# held stable behind them. A maximum delay of one sort period keeps the bits
# of a gray word within one capture window; hold is not checked across.
set_max_delay $sort_period -from [get_clocks link_clk] -to [get_clocks sort_clk]
set_max_delay $sort_period -from [get_clocks sort_clk] -to [get_clocks link_clk]
set_false_path -hold -from [get_clocks link_clk] -to [get_clocks sort_clk]
set_false_path -hold -from [get_clocks sort_clk] -to [get_clocks link_clk]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# Both reset pins are asynchronous and are released through synchronizers, so
# timing starts at the synchronizer outputs. The pins still get a budget, so
# that every port has a minimum and a maximum delay.
set_false_path -from [get_ports {link_rst_n sort_rst_n}]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
set link_inputs  [get_ports {link_rst_n phy_data* phy_k* phy_code_err* phy_disp_err* run_cmd_valid run_cmd[*]}]
set link_outputs [get_ports {run_cmd_ready run_active}]
set sort_inputs  [get_ports {sort_rst_n apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot* m_axis_tready}]
set sort_outputs [get_ports {apb_prdata* apb_pready apb_pslverr m_axis_tvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tuser*}]

set_input_delay  -max [expr {0.4 * $link_period}] -clock link_clk $link_inputs
set_input_delay  -min [expr {0.05 * $link_period}] -clock link_clk $link_inputs
set_output_delay -max [expr {0.4 * $link_period}] -clock link_clk $link_outputs
set_output_delay -min [expr {0.0}]                 -clock link_clk $link_outputs

set_input_delay  -max [expr {0.3 * $sort_period}] -clock sort_clk $sort_inputs
set_input_delay  -min [expr {0.05 * $sort_period}] -clock sort_clk $sort_inputs
set_output_delay -max [expr {0.3 * $sort_period}] -clock sort_clk $sort_outputs
set_output_delay -min [expr {0.0}]                 -clock sort_clk $sort_outputs

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
# Every input is driven by a small buffer in the neighbouring block. The cell
# is named without its library, so both corners find it.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# About four buffer inputs and 12 um of wire in the next block (fF).
set_load 4 [all_outputs]
