# Slow-corner timing of a synthesized netlist in OpenSTA.

# The netlist keeps the shared modules as hierarchy, and OpenSTA links it
# whole, so every path is timed across module boundaries. A module named in
# SNR_MODELS is replaced by the Liberty model that syn/block_model.tcl wrote
# for it, because the large build linked flat needs about 17 GB. Its
# internal slack and its size come from that script's figures.
suppress_msg 1111 1212

foreach lib $::env(SNR_LIBS) {
  read_liberty $lib
}
set models [dict create]
foreach module $::env(SNR_MODELS) {
  read_liberty $::env(SNR_MODEL_DIR)/$module.lib
  set info [dict create]
  set file [open $::env(SNR_MODEL_DIR)/$module.txt]
  foreach line [split [string trim [read $file]] "\n"] {
    dict set info [lindex $line 0] [lindex $line 1]
  }
  close $file
  dict set models $module $info
}
read_verilog $::env(SNR_NETLIST)
link_design $::env(SNR_TOP)
read_sdc $::env(SNR_SDC)

# The reset tree is a single unbuffered net with thousands of loads until
# placement, so paths through it are left to the routed check.
set_false_path -through [get_nets -of_objects [all_registers -async_pins]]

set reports $::env(SNR_REPORTS)
set summary [open $reports/snr_synth_summary.txt w]

# CELLS AND AREA
# Units are the first two levels of the instance name, with generate indices
# folded (u_opt/g_lane[*] holds all four lanes). Kept hierarchy is separated
# by "/" and flattened hierarchy by ".", so both count as a level. Cells of
# the top module itself count as "top".
proc unit_names { name } {
  regsub -all {\\?\[[0-9]+\\?\]} $name {[*]} name
  set path [split $name "/."]
  if { [llength $path] < 2 } {
    return [list top]
  }
  set units [list [lindex $path 0]]
  if { [llength $path] > 2 } {
    lappend units [join [lrange $path 0 1] "/"]
  }
  return $units
}

set cell_count [dict create]
set unit_cells [dict create]
set unit_flops [dict create]

proc walk { instance } {
  set iterator [$instance child_iterator]
  while { [$iterator has_next] } {
    set child [$iterator next]
    if { [$child is_leaf] } {
      set name [get_name [$child cell]]
      dict incr ::cell_count $name
      set cells 1
      set flops 0
      if { [dict exists $::models $name] } {
        set cells [dict get $::models $name cells]
        set flops [dict get $::models $name flops]
      }
      foreach unit [unit_names [get_full_name $child]] {
        dict incr ::unit_cells $unit $cells
        dict incr ::unit_flops $unit $flops
      }
    } else {
      walk $child
    }
  }
  $iterator finish
}
walk [sta::top_instance]

set cells 0
set flops 0
set macros 0
set area 0.0
dict for {name count} $cell_count {
  if { [dict exists $models $name] } {
    incr cells [expr { $count * [dict get $models $name cells] }]
    incr flops [expr { $count * [dict get $models $name flops] }]
    incr macros [expr { $count * [dict get $models $name macros] }]
    set area [expr { $area + $count * [dict get $models $name area_um2] }]
    continue
  }
  incr cells $count
  if { [string match fake* $name] } {
    incr macros $count
  }
  set lib_cell [lindex [get_lib_cells */$name] 0]
  set area [expr { $area + $count * [get_property $lib_cell area] }]
}

foreach register [all_registers -cells] {
  if { [string match fakeram* [get_property $register ref_name]] } {
    continue
  }
  incr flops
  foreach unit [unit_names [get_full_name $register]] {
    dict incr unit_flops $unit
  }
}

puts $summary "cells $cells"
puts $summary "flops $flops"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $area]

set file [open $reports/snr_synth_units.txt w]
puts $file [format "%-40s %10s %10s" unit cells flops]
foreach unit [lsort [dict keys $unit_cells]] {
  set unit_flop_count 0
  if { [dict exists $unit_flops $unit] } {
    set unit_flop_count [dict get $unit_flops $unit]
  }
  puts $file [format "%-40s %10d %10d" $unit [dict get $unit_cells $unit] $unit_flop_count]
}
close $file

# SLACK
# A modelled module's register-to-register paths count with the rest.
set wns [worst_slack -max]
dict for {module info} $models {
  set internal [dict get $info internal_wns_ps]
  puts $summary [format "internal_wns_ps_%s %.1f" $module $internal]
  if { $internal < $wns } {
    set wns $internal
  }
}
set tns [total_negative_slack -max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -slack_max -0.001]]
puts $summary [format "setup_wns_ps %.1f" $wns]
puts $summary [format "setup_tns_ps %.1f" $tns]
puts $summary "setup_failing_endpoints $failing"
close $summary

# WORST PATHS
# The second list keeps the worst path per pair of start and end signals,
# with bit indices dropped, so one wide bus does not fill the table.
set report $reports/snr_synth_paths.rpt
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
  > $reports/snr_synth_paths_full.rpt

# WORST PATH OF EACH UNIT
# Every unit's registers form a path group of their own, so the table has
# the worst path ending in each unit. Macros, modelled modules and outputs
# stay in the clock's own group.
set unit_registers [dict create]
foreach register [all_registers -cells] {
  dict lappend unit_registers [lindex [unit_names [get_full_name $register]] 0] $register
}
dict for {unit registers} $unit_registers {
  group_path -name "unit_$unit" -to $registers
}
set file [open $report a]
puts $file "\nWorst path ending in each unit (slack in ps, start -> end)"
dict for {unit registers} $unit_registers {
  foreach path_end [find_timing_paths -path_delay max -path_group "unit_$unit" \
    -group_path_count 1 -endpoint_path_count 1] {
    puts $file [format "%-16s %10.1f  %s -> %s" $unit [get_property $path_end slack] \
      [signal_name [get_property $path_end startpoint]] \
      [signal_name [get_property $path_end endpoint]]]
  }
}
close $file
