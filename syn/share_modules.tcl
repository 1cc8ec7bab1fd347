# Module sharing for hierarchical synthesis, sourced after the design is read.

# read_slang elaborates every instance into a module of its own
# (snr_pe$snr_npu_top.u_gemm.u_array.g_pe_row[0].g_pe_col[0].u_pe), so ABC
# would map each of the 1,024 PEs of the large build separately. Instances
# whose bodies are identical once private names are numbered alike are
# pointed at one module, which is then mapped once.
yosys rename -enumerate

# GROUP IDENTICAL BODIES
proc module_list { } {
  return [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
}

set modules [module_list]
set shared [dict create]
set merged 0
foreach module $modules {
  set module [string trim $module]
  if { [string first "\$" $module] < 0 } {
    continue
  }
  set base [string range $module 0 [expr { [string first "\$" $module] - 1 }]]
  set body [tee -q -s result.string dump =$module]
  regsub {\n\s*module [^\n]*\n} $body "\nmodule\n" body
  set key "$base\n$body"
  if { [dict exists $shared $key] } {
    chtype -map $module [dict get $shared $key]
    incr merged
  } else {
    dict set shared $key $module
  }
}
hierarchy -check -top $::env(DESIGN_NAME)
puts "share_modules: $merged instance modules merged into [dict size $shared]"

# NAME THE SHARED MODULES
# A module with one body takes its source name, so reports read snr_pe.
set variants [dict create]
dict for {key module} $shared {
  set base [lindex [split $key "\n"] 0]
  dict lappend variants $base $module
}
set names [module_list]
dict for {base list} $variants {
  set index 0
  foreach module $list {
    if { [llength $list] == 1 } {
      set name $base
    } else {
      set name "${base}_v$index"
    }
    incr index
    if { [lsearch -exact $names $name] < 0 } {
      yosys rename $module $name
      chtype -map $module $name
    }
  }
}

# KEPT MODULES
# The replicated datapath modules stay as hierarchy whatever their size, so
# each is mapped once. SNR_KEEP_MODULES names them by source name, and a
# module that the run does not contain is skipped.
foreach module [module_list] {
  set base [lindex [split $module "\$"] 0]
  regsub {_v[0-9]+$} $base {} base
  if { [lsearch -exact $::env(SNR_KEEP_MODULES) $base] >= 0 } {
    setattr -mod -set keep_hierarchy 1 =$module
  }
}
hierarchy -check -top $::env(DESIGN_NAME)

# HARDENED CHILDREN
# A child named in BLOCKS was laid out on its own and is placed as a macro,
# so its module is emptied and the netlist instantiates the macro by name.
# It must come out of the merge as one module under its source name. The
# flow's hierarchy pass needs a gate cost for every black box, and one gate
# keeps the child's size out of that decision.
if { [info exists ::env(BLOCKS)] } {
  foreach block $::env(BLOCKS) {
    if { [lsearch -exact [module_list] $block] < 0 } {
      error "share_modules: block $block is not one module of $::env(DESIGN_NAME)"
    }
    blackbox =$block
    setattr -mod -set gate_cost_equivalent 1 =$block
  }
  hierarchy -check -top $::env(DESIGN_NAME)
}
