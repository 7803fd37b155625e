# ============================================================================
# ahs_cdb_top.sdc : clock and port budgets of the hit buffer
# ============================================================================
# Also used for a single unit of the hit buffer, whose clock and reset ports
# carry the same names.

# ----------------------------------------------------------------------------
# Clock (ps)
# ----------------------------------------------------------------------------
set period 8000

create_clock -name clk -period $period [get_ports clk]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset pin is asynchronous and released through a synchronizer, so
# timing starts at the synchronizer output.
set_false_path -from [get_ports rst_n]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The pending flags and the trigger pin pass through the arbiter and the
# ring write in the clock they arrive, within the same 30 % input budget.
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay  -max [expr {0.3 * $period}]  -clock clk $inputs
set_input_delay  -min [expr {0.05 * $period}] -clock clk $inputs
set_output_delay -max [expr {0.3 * $period}]  -clock clk $outputs
set_output_delay -min [expr {0.0}]            -clock clk $outputs
