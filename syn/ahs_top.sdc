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
