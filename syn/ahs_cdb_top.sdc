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

# Setup allows 100 ps of period jitter, because the 125 MHz clock comes from
# off the block, and 50 ps of tree skew. Hold is timed only once the tree
# is built, when its skew is already in the clock arrivals and jitter cannot
# part the two edges of the check, so hold keeps 20 ps for tree variation
# that the flow does not derate.
set setup_uncertainty 150
set hold_uncertainty  20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# Slew at the register clock pins until the tree is built. Timing ignores it
# once the clock is propagated, and the tree then starts from the port
# transition below.
set clock_transition 40
set_clock_transition $clock_transition [get_clocks clk]
set_input_transition $clock_transition [get_ports clk]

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

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
# Inputs are driven by the smallest buffer that the flow may place. The cell
# is named without its library, so the slow and the fast corner each find
# their own.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Four buffer inputs (0.5 fF each) and about 12 um of wire (fF)
set output_load 4.0
set_load $output_load $outputs
