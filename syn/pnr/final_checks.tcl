# ============================================================================
# final_checks.tcl : per-corner slack and routing of the final layout
# ============================================================================
# Runs after the flow's final report, with the extracted parasitics loaded.
set reports $::env(REPORTS_DIR)

# ----------------------------------------------------------------------------
# Worst setup and hold path of each corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
    report_checks -path_delay max -corner $corner -group_path_count 1 \
        > $reports/6_final_setup_$corner.rpt
    report_checks -path_delay min -corner $corner -group_path_count 1 \
        > $reports/6_final_hold_$corner.rpt
}

# ----------------------------------------------------------------------------
# Signal nets without wires
# ----------------------------------------------------------------------------
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}

set channel [open $reports/6_final_nets.rpt w]
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets $unrouted"
puts $channel "design routed [expr {[design_is_routed] ? "yes" : "no"}]"
close $channel
