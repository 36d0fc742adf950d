# -----------------------------------------------------------------------------
# synth.tcl : synthesis and slow-corner timing of one top
# -----------------------------------------------------------------------------

# Words are name=value: top, params, sources (files and .f lists), defines,
# blackboxes, keep, keep_mode, cache, libs, lefs, sdc, netlist, stages, effort, threads,
# paths.
array set option {
  params     {}
  defines    {}
  blackboxes {}
  keep       {}
  keep_mode  ports
  cache      {}
  lefs       {}
  stages     {}
  effort     medium
  threads    8
  paths      20
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: malformed word '$word'"
  }
  set option($name) $value
}
foreach name {top sources libs sdc netlist} {
  if {![info exists option($name)] || $option($name) eq ""} {
    error "synth.tcl: $name= is missing"
  }
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
proc read_file_list {list_file} {
  set files {}
  set channel [open $list_file r]
  while {[gets $channel line] >= 0} {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list $nested]
    } elseif {[string match "-*" $line] || [string match "+*" $line]} {
      close $channel
      error "synth.tcl: option '$line' in $list_file is not handled"
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set sources {}
foreach word $option(sources) {
  if {[string match "*.f" $word]} {
    lappend sources {*}[read_file_list $word]
  } else {
    lappend sources $word
  }
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
set_thread_count $option(threads)
foreach lib $option(libs) {
  read_liberty $lib
}
foreach lef $option(lefs) {
  read_lef $lef
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set read_args [list -top $option(top)]
foreach param $option(params) {
  lappend read_args -parameter $param
}
foreach define $option(defines) {
  lappend read_args -define $define
}

# Macro simulation models sit in the lists; the macros come from Liberty.
foreach box $option(blackboxes) {
  lappend read_args -blackbox $box
}

# Black boxes with parameters are named by them, as the equivalence
# reference names its boxes.
lappend read_args -boxes_by_parameters

# Kept modules keep the ports of the text. Under keep_mode=in_place each is
# built where it stands, with the times of the whole design. Under ports
# each is built once alone by its own estimate, which met the clock in the
# banks while the estimate of the whole missed it on the same paths, whose
# wires are longer on the whole die. The full-size build stays with ports:
# in place it ran out of memory.
if {$option(keep) ne ""} {
  if {$option(keep_mode) ni {ports in_place}} {
    error "synth.tcl: keep_mode must be ports or in_place"
  }
  set_keep_hierarchy -$option(keep_mode) {*}$option(keep)
}

# A run that was ended takes the modules it had built from the cache.
if {$option(cache) ne ""} {
  set_build_cache $option(cache)
}
read_rtl {*}$read_args {*}$sources
set_design_rules -same_polarity
read_sdc $option(sdc)

# The stages guide the equivalence check of this netlist.
set synth_args [list -effort $option(effort)]
if {$option(stages) ne ""} {
  lappend synth_args -stages $option(stages)
}
synthesize {*}$synth_args

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
puts "@@ results"
report_results
puts "@@ worst slack"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "@@ area"
report_design_area
puts "@@ endpoints"
report_checks -path_count $option(paths) -format end -digits 1
puts "@@ paths"
report_checks -path_count $option(paths) -format full -digits 1
puts "@@ estimate"
report_estimate
puts "@@ cells"
report_cell_usage
puts "@@ end"

write_netlist $option(netlist)
