# ROUTED DESIGN AT BOTH CORNERS
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Each check writes one line of name, verdict and figure, and the Makefile
# fails the run on a missing line as well as on a failed one.
set summary [open $::env(REPORTS_DIR)/snr_signoff.txt w]

proc check { name ok value } {
  puts $::summary [format "%-22s %s %s" $name [expr { $ok ? "pass" : "fail" }] $value]
}

# ROUTING
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terms [expr { [$net getITermCount] + [$net getBTermCount] }]
  if { $terms >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
check unrouted_nets [expr { $unrouted == 0 && [design_is_routed] }] $unrouted

# The router writes one entry per remaining violation.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set violations [llength [regexp -all -inline {violation type:} \
    [read [open $drc_file]]]]
  check router_drc [expr { $violations == 0 }] $violations
} else {
  check router_drc 0 "no report"
}

# TIMING
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {kind min_max} {setup max hold min} {
    set wns [sta::worst_slack_scene $scene $min_max]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    check ${kind}_wns_$corner [expr { $wns >= 0 }] "[sta::format_time $wns 1] ps"
    check ${kind}_tns_$corner [expr { $tns >= 0 }] "[sta::format_time $tns 1] ps"
  }
}

# SIZE
set cells 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isFiller] } {
    incr cells
  }
}
check cells 1 $cells
close $summary

# WORST PATHS
set report $::env(REPORTS_DIR)/snr_signoff_paths.rpt
foreach corner {WC BC} {
  foreach min_max {max min} {
    report_checks -scenes $corner -path_delay $min_max -group_path_count 10 \
      -format summary >> $report
    report_checks -scenes $corner -path_delay $min_max -fields {slew cap fanout} \
      >> $report
  }
}
