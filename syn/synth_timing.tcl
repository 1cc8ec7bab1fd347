# SLOW CORNER ONLY
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# The reset tree is a single unbuffered net with thousands of loads until
# placement, so paths through it are left to the routed check.
set_false_path -through [get_nets -of_objects [all_registers -async_pins]]

set summary [open $::env(REPORTS_DIR)/snr_synth_summary.txt w]
set scene [sta::find_scene WC]

# CELLS AND AREA
# Units are counted by the first two levels of the instance name, so
# u_gemm/u_array is a unit of its own and the top's glue counts as "top".
set cells 0
set flops 0
set macros 0
set area 0.0
set unit_cells [dict create]
set unit_flops [dict create]
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set sequential [expr { [$master isSequential] && ![$master isBlock] }]
  incr cells
  incr flops $sequential
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]

  set path [split [$inst getName] "/"]
  set units [list top]
  if { [llength $path] > 1 } {
    set units [list [lindex $path 0]]
    if { [llength $path] > 2 } {
      lappend units [join [lrange $path 0 1] "/"]
    }
  }
  foreach unit $units {
    dict incr unit_cells $unit
    dict incr unit_flops $unit $sequential
  }
}
set dbu [$block getDbUnitsPerMicron]
puts $summary "cells $cells"
puts $summary "flops $flops"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" [expr { $area / $dbu / $dbu }]]

set file [open $::env(REPORTS_DIR)/snr_synth_units.txt w]
puts $file [format "%-48s %10s %10s" unit cells flops]
foreach unit [lsort [dict keys $unit_cells]] {
  puts $file [format "%-48s %10d %10d" $unit [dict get $unit_cells $unit] \
    [dict get $unit_flops $unit]]
}
close $file

# SLACK
set wns [sta::worst_slack_scene $scene max]
set tns [sta::total_negative_slack_scene_cmd $scene max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -slack_max -0.001]]
puts $summary "setup_wns_ps [sta::format_time $wns 1]"
puts $summary "setup_tns_ps [sta::format_time $tns 1]"
puts $summary "setup_failing_endpoints $failing"
close $summary

# WORST PATHS
# The second list keeps the worst path per pair of start and end signals,
# with bit indices dropped, so one wide bus does not fill the table.
set report $::env(REPORTS_DIR)/snr_synth_paths.rpt
report_checks -path_delay max -group_path_count 10 -format summary > $report

proc signal_name { pin } {
  set name [get_full_name $pin]
  regsub {/[A-Za-z0-9_]+$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]$} $name {[*]} name
  return $name
}

set seen [dict create]
set rows {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack] {
  set start [signal_name [get_property $path_end startpoint]]
  set end [signal_name [get_property $path_end endpoint]]
  if { ![dict exists $seen "$start $end"] } {
    dict set seen "$start $end" 1
    lappend rows [format "%10.1f  %s -> %s" [get_property $path_end slack] $start $end]
  }
  if { [llength $rows] == 10 } {
    break
  }
}
set file [open $report a]
puts $file "\nWorst path per signal pair (slack in ps, start -> end)"
puts $file [join $rows "\n"]
close $file

report_checks -path_delay max -group_path_count 10 -fields {fanout} \
  > $::env(REPORTS_DIR)/snr_synth_paths_full.rpt
