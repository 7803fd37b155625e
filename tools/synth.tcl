# ============================================================================
# synth.tcl : a block or unit synthesized for ASAP7
# ============================================================================
# Arguments: output folder, then top-level parameters as NAME=VALUE. Without
# parameters the default build is synthesized. SYN_TOP, SYN_FILES, SYN_SDC and
# SYN_CLOCKS pick the design; the sorter is the default.
set out      [lindex $argv 0]
set params   [lrange $argv 1 end]
proc setting {name default} {
    expr {[info exists ::env($name)] && $::env($name) ne "" ? $::env($name) : $default}
}
set top      [setting SYN_TOP ahs_top]
set files    [setting SYN_FILES rtl/ahs.f]
set sdc      [setting SYN_SDC syn/ahs_top.sdc]
set clocks   [setting SYN_CLOCKS {sort_clk link_clk}]
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set threads  [expr {[info exists ::env(NUM_CORES)] ? $::env(NUM_CORES) : 4}]

# ----------------------------------------------------------------------------
# Libraries: the cells first, because the first library sets the time unit
# ----------------------------------------------------------------------------
read_liberty [list \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz]
read_liberty $lib_dir/fakeram7_2048x39.lib
read_liberty $lib_dir/fakeregfile_128x64.lib

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set sources {}
set includes {}
set list [open $files]
foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {[string match "+incdir+*" $line]} {
        lappend includes [string range $line 8 end]
        continue
    }
    if {$line eq "" || [string match "#*" $line]} {
        continue
    }
    lappend sources $line
}
close $list

set param_options {}
foreach param $params {
    lappend param_options -parameter $param
}

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_thread_count $threads

set include_options {}
foreach dir $includes {
    lappend include_options -include $dir
}
read_rtl -top $top {*}$include_options {*}$param_options {*}$sources
read_sdc $sdc

# RTL reference for the equivalence check
write_reference -findings $out/reference.found $out/reference.v
synthesize -stages $out/stages

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
write_netlist $out/$top.v
report_cell_usage > $out/cells.rpt
report_checks -path_delay max -group_path_count 3 > $out/setup.rpt
report_checks -path_delay min -group_path_count 1 > $out/hold.rpt

# Every endpoint of each clock with its slack, for the table by unit
foreach clock $clocks {
    report_checks -path_delay max -to [get_clocks $clock] > $out/setup_$clock.rpt
    report_checks -path_delay max -to [get_clocks $clock] -format end \
        -group_path_count 1000000 > $out/endpoints_$clock.rpt
}
report_worst_slack -max > $out/wns.rpt
