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

close $report
