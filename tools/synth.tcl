# =============================================================================
# synth.tcl : gatesyn synthesis of one unit
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================

# top out_dir sdc threads -lib FILE.. -rtl FILE.. [-dont_use CELL..]
#   [-param NAME=VALUE..] [-define NAME..] [-keep MODULE..] [-cache DIR]
#   [-boundaries FILE]
lassign $argv top out_dir sdc threads
set libs     {}
set sources  {}
set dont_use {}
set params   {}
set defines  {}
set keep     {}
set cache    {}
set boundaries {}
set target   ""
foreach word [lrange $argv 4 end] {
  switch -- $word {
    -lib      { set target libs }
    -rtl      { set target sources }
    -dont_use { set target dont_use }
    -param    { set target params }
    -define   { set target defines }
    -keep     { set target keep }
    -cache    { set target cache }
    -boundaries { set target boundaries }
    default   { lappend $target $word }
  }
}
if {$top eq "" || [llength $libs] == 0 || [llength $sources] == 0} {
  puts stderr "synth.tcl: usage: top out_dir sdc threads -lib FILE.. -rtl FILE.. \[-dont_use CELL..\] \[-param NAME=VALUE..\] \[-define NAME..\] \[-keep MODULE..\] \[-cache DIR\] \[-boundaries FILE\]"
  exit 3
}

# =============================================================================
# Read and build
# =============================================================================

set_thread_count $threads
if {[llength $cache] > 0} {
  set_build_cache [lindex $cache 0]
}
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set overrides {}
foreach param $params {
  lappend overrides -parameter $param
}
foreach define $defines {
  lappend overrides -define $define
}

# Kept modules keep the ports of the text and are built once for all their
# places, so that repeated units share one netlist.
if {[llength $keep] > 0} {
  set_keep_hierarchy -ports {*}$keep
}
read_rtl -top $top {*}$overrides {*}$sources
link_design $top
set for_synthesis 1
read_sdc $sdc

synthesize
write_netlist $out_dir/$top.v

# =============================================================================
# Reports
# =============================================================================

report_results
report_estimate -path_count 2
report_checks -path_count 3 -format end
report_checks -path_count 1

puts "=== memories"
report_memories
puts "=== end"

# =============================================================================
# Paths between units
# =============================================================================

# Each line of the boundary file names a border and the nets that cross it.
# The worst slack of the paths through a net is that of its driver, so each
# border gets the least slack of the drivers of its nets, with ideal clocks.
if {[llength $boundaries] > 0} {
  set table [open $out_dir/boundaries.txt w]
  set source [open [lindex $boundaries 0] r]
  foreach line [split [read $source] "\n"] {
    regsub {#.*} $line {} line
    if {[llength $line] == 0} {
      continue
    }
    lassign $line name pattern
    set nets [get_nets -quiet $pattern]
    set worst 1e30
    set timed 0
    foreach pin [get_pins -quiet -of_objects $nets -filter "direction == output"] {
      set slack [get_property $pin slack_max]
      if {$slack < 1e29} {
        incr timed
        if {$slack < $worst} {
          set worst $slack
        }
      }
    }
    puts $table [format "%-24s %8d %8d %12.1f" $name [llength $nets] $timed $worst]
    flush $table
  }
  close $source
  close $table
}

# =============================================================================
# Summary
# =============================================================================

# The cell area comes from the Liberty models so that the summary does not
# depend on the layout of a printed report.
set area 0.0
set cells [get_cells -hierarchical *]
foreach cell $cells {
  set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
}

set summary [open $out_dir/summary.txt w]
puts $summary "unit      $top"
puts $summary "sta_ps    [format %.1f [worst_slack -max]]"
puts $summary "tns_ps    [format %.1f [total_negative_slack -max]]"
puts $summary "cells     [llength $cells]"
puts $summary "flops     [llength [all_registers]]"
puts $summary "area_um2  [format %.3f $area]"
close $summary
