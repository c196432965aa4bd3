# =============================================================================
# synth.tcl : gatesyn synthesis of one unit
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================

# top out_dir sdc threads -lib FILE.. -rtl FILE.. [-dont_use CELL..] [-param NAME=VALUE..]
lassign $argv top out_dir sdc threads
set libs     {}
set sources  {}
set dont_use {}
set params   {}
set target   ""
foreach word [lrange $argv 4 end] {
  switch -- $word {
    -lib      { set target libs }
    -rtl      { set target sources }
    -dont_use { set target dont_use }
    -param    { set target params }
    default   { lappend $target $word }
  }
}
if {$top eq "" || [llength $libs] == 0 || [llength $sources] == 0} {
  puts stderr "synth.tcl: usage: top out_dir sdc threads -lib FILE.. -rtl FILE.. \[-dont_use CELL..\] \[-param NAME=VALUE..\]"
  exit 3
}

# =============================================================================
# Read and build
# =============================================================================

set_thread_count $threads
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set overrides {}
foreach param $params {
  lappend overrides -parameter $param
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
report_checks -path_count 3 -format end
report_checks -path_count 1

puts "=== memories"
report_memories
puts "=== end"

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
