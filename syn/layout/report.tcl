# =============================================================================
# report.tcl : routed results of one unit by corner
# =============================================================================

set report_file $::env(REPORTS_DIR)/eru_layout.txt
set paths_file  $::env(REPORTS_DIR)/eru_paths.txt
set report      [open $report_file w]

# =============================================================================
# Wiring
# =============================================================================

# Every signal net with two or more terminals must carry a routed wire.
set block     [ord::get_db_block]
set needed    0
set unrouted  {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} {
    continue
  }
  incr needed
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "nets_needed     $needed"
puts $report "nets_unrouted   [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted_net    $name"
}

# =============================================================================
# Cells
# =============================================================================

# Fillers, taps and end caps are left out of the count and the area.
set units     [$block getDbUnitsPerMicron]
set cells     0
set area      0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
puts $report "cells           $cells"
puts $report "flops           [llength [all_registers]]"
puts $report [format "area_um2        %.1f" $area]

# =============================================================================
# Timing by corner
# =============================================================================

set paths [open $paths_file w]
close $paths

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report [format "setup_ps        %-4s %.1f" $corner $setup]
  puts $report [format "hold_ps         %-4s %.1f" $corner $hold]
  puts $report [format "setup_tns_ps    %-4s %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $report [format "hold_tns_ps     %-4s %.1f" $corner [total_negative_slack -min -corner $corner]]

  foreach {side delay} {setup max hold min} {
    set paths [open $paths_file a]
    puts $paths "=== $side $corner"
    close $paths
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -format full_clock_expanded >> $paths_file
  }

  # Port paths, to check the budgets of the neighbours
  foreach side {inputs outputs} {
    set paths [open $paths_file a]
    puts $paths "=== setup $corner $side"
    close $paths
    if {$side eq "inputs"} {
      report_checks -path_delay max -corner $corner -from [all_inputs] \
        -format full_clock_expanded >> $paths_file
    } else {
      report_checks -path_delay max -corner $corner -to [all_outputs] \
        -format full_clock_expanded >> $paths_file
    }
  }
}

# =============================================================================
# XOR2 and XNOR2 at the fast corner
# =============================================================================

# The fast library gives these cells an unconditional arc from each input
# that the slow library lacks, and the timer drops it at both corners. Hold
# is then timed on the conditional arcs of the fast library, which must be
# there for every input of every master in use, and the worst hold slack
# through the cells is reported for the margin that covers the dropped arc.
set xor_cells [concat [get_cells -quiet -filter "ref_name =~ XOR2*" *] \
                      [get_cells -quiet -filter "ref_name =~ XNOR2*" *]]
puts $report "xor_cells       [llength $xor_cells]"

set masters {}
set uses    {}
foreach cell $xor_cells {
  set master [get_property $cell ref_name]
  if {![dict exists $masters $master]} {
    dict set masters $master [get_full_name $cell]
  }
  dict incr uses $master
}
foreach master [lsort [dict keys $uses]] {
  puts $report "xor_master      $master [dict get $uses $master]"
}
set arcs   0
set timed  0
foreach master [lsort [dict keys $masters]] {
  set name [dict get $masters $master]
  foreach input {A B} {
    sta::redirect_string_begin
    report_edges -from [get_pins $name/$input] -to [get_pins $name/Y]
    set edges [sta::redirect_string_end]
    foreach line [split $edges "\n"] {
      if {![regexp {^\s*[\^v] -> [\^v] (\S+)$} $line -> values]} {
        continue
      }
      incr arcs
      set numbers [split $values :]
      set fine [expr {[llength $numbers] == 2 * [llength $::env(CORNERS)]}]
      foreach number $numbers {
        if {![string is double -strict $number]} {
          set fine 0
        }
      }
      incr timed $fine
    }
  }
}
puts $report "xor_arcs        $arcs"
puts $report "xor_arcs_timed  $timed"

set xor_outputs [get_pins -quiet -of_objects $xor_cells -filter "direction == output"]
foreach corner $::env(CORNERS) {
  set hold none
  if {[llength $xor_outputs] > 0} {
    set ends [find_timing_paths -path_delay min -corner $corner -through $xor_outputs \
                -group_path_count 1 -endpoint_path_count 1]
    if {[llength $ends] > 0} {
      set hold [format %.1f [get_property [lindex $ends 0] slack]]
    }
  }
  puts $report [format "xor_hold_ps     %-4s %s" $corner $hold]
}

close $report
