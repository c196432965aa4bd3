# =============================================================================
# timing.tcl : whole-path timing of a hierarchical netlist
# =============================================================================

# =============================================================================
# Inputs
# =============================================================================

foreach name {TIMING_TOP TIMING_NETLIST TIMING_SDC TIMING_LIBS TIMING_BORDERS TIMING_OUT TIMING_THREADS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "timing.tcl: $name is not set"
  }
}
set top       $::env(TIMING_TOP)
set out_dir   $::env(TIMING_OUT)
set started   [clock seconds]

set_thread_count $::env(TIMING_THREADS)

# =============================================================================
# Read and link
# =============================================================================

# Timing is taken from the Liberty models alone, before placement, with
# ideal clocks and no wire load, so that every run uses the same estimate.
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $top
read_sdc $::env(TIMING_SDC)

set report [open $out_dir/timing.txt w]
set paths  [open $out_dir/paths.txt w]

# =============================================================================
# Whole design
# =============================================================================

set worst [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]
if {[llength $worst] != 1} {
  error "timing.tcl: no timed path in $top"
}
set failing [find_timing_paths -path_delay max -slack_max 0 -endpoint_path_count 1 -group_path_count 1000000]

puts $report "=== design"
puts $report [format "%-12s %s" top $top]
puts $report [format "%-12s %.1f" worst_ps [get_property [lindex $worst 0] slack]]
puts $report [format "%-12s %d" failing [llength $failing]]
puts $report [format "%-12s %s" start [get_full_name [get_property [lindex $worst 0] startpoint]]]
puts $report [format "%-12s %s" end [get_full_name [get_property [lindex $worst 0] endpoint]]]
puts $report "=== end"
flush $report

puts $paths "=== worst path of $top"
close $paths
report_checks -path_delay max -group_path_count 1 -fields {fanout capacitance} >> $out_dir/paths.txt
set paths [open $out_dir/paths.txt a]

# =============================================================================
# Borders
# =============================================================================

# Each line of the border file names a border and the pins of the unit on
# one side. The worst path through those pins is timed whole, from its
# launching register or port to its capturing register or port.
puts $report "=== borders"
set source [open $::env(TIMING_BORDERS) r]
foreach line [split [read $source] "\n"] {
  regsub {#.*} $line {} line
  if {[llength $line] == 0} {
    continue
  }
  lassign $line name pattern
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    puts $report [format "%-24s %8d %10s %s %s" $name 0 none - -]
    flush $report
    continue
  }
  set ends [find_timing_paths -path_delay max -through $pins -sort_by_slack -group_path_count 1]
  if {[llength $ends] == 0} {
    puts $report [format "%-24s %8d %10s %s %s" $name [llength $pins] untimed - -]
    flush $report
    continue
  }
  set path [lindex $ends 0]
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  puts $report [format "%-24s %8d %10.1f %s %s" $name [llength $pins] [get_property $path slack] $start $end]
  flush $report

  puts $paths "=== worst path across $name"
  close $paths
  report_checks -path_delay max -through $pins -group_path_count 1 -fields {fanout capacitance} \
    >> $out_dir/paths.txt
  set paths [open $out_dir/paths.txt a]
}
close $source
puts $report "=== end"
flush $report

# =============================================================================
# Port budgets of the unit layouts
# =============================================================================

# Constraint files are read in an interpreter of their own, in which every
# design command finds nothing, so that only their variables and budget
# tables are kept. The layout file then stops because no unit matches.
proc read_budgets {file} {
  set reader [interp create]
  $reader eval {proc unknown args {return {}}}
  catch {$reader eval [list source $file]}
  set values {}
  foreach name {clock_period clock_uncertainty} {
    if {[$reader eval [list info exists $name]]} {
      dict set values $name [$reader eval [list set $name]]
    }
  }
  foreach name {port_kind port_budget} {
    if {[$reader eval [list array exists $name]]} {
      dict set values $name [$reader eval [list array get $name]]
    }
  }
  interp delete $reader
  return $values
}

# Unit instances of the top, by module
array set instance_of {
  eru_regs      u_regs
  eru_ingress   u_ingress
  eru_window    u_window
  eru_table     u_bmu/u_table
  eru_bmu       u_bmu
  eru_bmu_step  u_bmu/g_step*.u_step
  eru_trellis   g_block*.g_direction*.u_trellis
  eru_merge     g_block*.u_merge
  eru_egress    u_egress
  eru_reconf    u_reconf
  eru_train     u_train
  eru_track     u_track
  eru_mon       u_mon
}

# Each port of a unit gets the figure that its layout budget stands for,
# from the loads on the far side of the border, which have the arrival of
# the driver because wires are not estimated. For an input it is the latest
# arrival at the border, for an output the time that the paths need beyond
# the border, counted like an output delay. Ports of the reset and test tree
# are untimed here.
if {[info exists ::env(TIMING_BUDGETS)] && $::env(TIMING_BUDGETS) ne ""} {
  set top_values    [read_budgets $::env(TIMING_SDC)]
  set layout_values [read_budgets $::env(TIMING_BUDGETS)]
  foreach {values names} [list $top_values {clock_period clock_uncertainty} \
                               $layout_values {port_kind port_budget}] {
    foreach name $names {
      if {![dict exists $values $name]} {
        error "timing.tcl: no $name in the constraints"
      }
    }
  }
  set cycle [expr {[dict get $top_values clock_period] - [dict get $top_values clock_uncertainty]}]
  array set port_kind   [dict get $layout_values port_kind]
  array set port_budget [dict get $layout_values port_budget]

  puts $report "=== ports"
  foreach unit [lsort [array names port_kind]] {
    if {![info exists instance_of($unit)]} {
      error "timing.tcl: no instance of $unit"
    }
    set instance $instance_of($unit)
    set inside "^[string map {* {[^/]*} . {\.}} $instance]/"
    foreach {name kind} $port_kind($unit) {
      if {$kind eq "tree"} {
        continue
      }
      set input [string match i_* $name]
      set budget $port_budget($unit.$name)
      set pins [get_pins -quiet [list $instance/$name "$instance/$name\[*\]"]]
      if {[llength $pins] == 0} {
        puts $report [format "%-14s %-20s %-14s %6d %10s %10s %8.0f" $unit $name $kind 0 none - $budget]
        continue
      }
      set worst_slack 1e30
      set figure -1e30
      foreach load [get_fanout -from $pins -pin_levels 1] {
        # Loads are input pins of cells, or output ports of the top
        set load_name [get_full_name $load]
        set port [expr {[string first / $load_name] < 0}]
        if {[get_property $load direction] ne ($port ? "output" : "input")
            || (!$port && [get_property $load is_hierarchical])} {
          continue
        }
        if {[regexp $inside $load_name] != $input} {
          continue
        }
        set slack [get_property $load slack_max]
        set arrival [get_property $load arrival_max]
        if {$slack >= 1e29 || $arrival <= -1e29} {
          continue
        }
        set value [expr {$input ? $arrival : $cycle - $slack - $arrival}]
        set figure [expr {max($figure, $value)}]
        set worst_slack [expr {min($worst_slack, $slack)}]
      }
      if {$worst_slack >= 1e29} {
        puts $report [format "%-14s %-20s %-14s %6d %10s %10s %8.0f" $unit $name $kind [llength $pins] untimed - $budget]
      } else {
        puts $report [format "%-14s %-20s %-14s %6d %10.1f %10.1f %8.0f" $unit $name $kind [llength $pins] \
                        $worst_slack $figure $budget]
      }
      flush $report
    }
  }
  puts $report "=== end"
}

puts $report [format "%-12s %d" seconds [expr {[clock seconds] - $started}]]
close $report
close $paths
