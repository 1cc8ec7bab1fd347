# Timing model of one replicated module for the top-level timing.

# The module is timed alone under the project's constraints, which gives its
# register-to-register slack, and OpenSTA then writes a Liberty model of its
# ports. The top-level timing uses that model for every instance. The cell,
# flop and area figures go beside the model, so the top-level report can
# still count what the model stands for.
suppress_msg 1111 1212

foreach lib $::env(SNR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SNR_NETLIST)
set module $::env(SNR_MODULE)
link_design $module
read_sdc $::env(SNR_SDC)
set_false_path -through [get_nets -of_objects [all_registers -async_pins]]

# SIZE
set cells 0
set macros 0
set area 0.0
proc walk { instance } {
  set iterator [$instance child_iterator]
  while { [$iterator has_next] } {
    set child [$iterator next]
    if { [$child is_leaf] } {
      set cell [$child liberty_cell]
      incr ::cells
      if { [string match fakeram* [get_name $cell]] } {
        incr ::macros
      }
      set ::area [expr { $::area + [get_property $cell area] }]
    } else {
      walk $child
    }
  }
  $iterator finish
}
walk [sta::top_instance]
set flops 0
foreach register [all_registers -cells] {
  if { ![string match fakeram* [get_property $register ref_name]] } {
    incr flops
  }
}

# INTERNAL SLACK
# Paths to and from the ports are timed again at the top through the model.
set internal [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1 -sort_by_slack]
set slack 1e30
if { [llength $internal] > 0 } {
  set slack [get_property [lindex $internal 0] slack]
}

set out $::env(SNR_MODEL_DIR)
set file [open $out/$module.txt w]
puts $file "cells $cells"
puts $file "flops $flops"
puts $file "macros $macros"
puts $file [format "area_um2 %.3f" $area]
puts $file [format "internal_wns_ps %.1f" $slack]
close $file
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 5 -format summary > $out/$module.paths.rpt

write_timing_model -library_name ${module}_model $out/$module.lib
