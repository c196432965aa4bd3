# =============================================================================
# timing.tcl : whole-path timing of a hierarchical netlist
# =============================================================================

# =============================================================================
# Inputs
# =============================================================================

foreach name {TIMING_TOP TIMING_NETLIST TIMING_SDC TIMING_LIBS TIMING_MACRO_LIBS TIMING_BORDERS
              TIMING_BUDGETS TIMING_OUT TIMING_THREADS} {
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
proc library_names {} {
  set names {}
  foreach library [get_libs -quiet *] {
    lappend names [get_name $library]
  }
  return $names
}

set macro_libraries {}
foreach lib $::env(TIMING_LIBS) {
  set before [library_names]
  read_liberty $lib
  if {$lib in $::env(TIMING_MACRO_LIBS)} {
    foreach name [library_names] {
      if {$name ni $before} {
        lappend macro_libraries $name
      }
    }
  }
}
foreach lib $::env(TIMING_MACRO_LIBS) {
  if {$lib ni $::env(TIMING_LIBS)} {
    error "timing.tcl: macro library $lib is not among the libraries read"
  }
}
read_verilog $::env(TIMING_NETLIST)
link_design $top
read_sdc $::env(TIMING_SDC)

set report [open $out_dir/timing.txt w]
set paths  [open $out_dir/paths.txt w]

# =============================================================================
# Units and border crossings
# =============================================================================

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
  eru_profile   u_profile
}

# Every hierarchical instance must be a unit, so that each leaf cell belongs
# to exactly one unit, the deepest that holds it. Boxed units have no cells.
set units [dict create]
set kept  [dict create]
set unit_cells [dict create]
foreach module [array names instance_of] {
  foreach cell [get_cells -quiet $instance_of($module)] {
    set name [get_full_name $cell]
    dict set units $name $module
    dict set unit_cells $name $cell
    if {![string match *__boxed [get_property $cell ref_name]]} {
      dict set kept $name $cell
    }
  }
}
foreach cell [get_cells -hierarchical -quiet *] {
  if {[get_property $cell is_hierarchical] && ![dict exists $units [get_full_name $cell]]} {
    error "timing.tcl: instance [get_full_name $cell] is no unit"
  }
}

# Unit of a leaf pin or port. Cells of the top itself belong to the top,
# the ports of the top are a place of their own, and an empty result means
# that the pin is in no known place.
proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] == 1} {
    return ports
  }
  for {set last [expr {[llength $parts] - 2}]} {$last >= 0} {incr last -1} {
    set prefix [join [lrange $parts 0 $last] /]
    if {[dict exists $::units $prefix]} {
      return $prefix
    }
  }
  return [expr {[llength $parts] == 2 ? "top" : ""}]
}

# Clock pins, which are not timed here
proc untimed_pin {name} {
  return [regexp {(^|/)(i_clk|i_[a-z_]*_clk)(\[|$)} $name]
}

# Input delay of a port of the top before routes
proc input_delay {name} {
  return [expr {$name eq "i_rst_n" ? $::reset_max : $::input_max}]
}

proc is_port {name} {
  return [expr {[string first / $name] < 0}]
}

# A driver is a leaf output pin or an input port of the top, a load a leaf
# input pin or an output port of the top.
proc pin_role {pin} {
  set direction [get_property $pin direction]
  if {[is_port [get_full_name $pin]]} {
    return [expr {$direction eq "input" ? "driver" : "load"}]
  }
  if {[get_property $pin is_hierarchical]} {
    return hierarchical
  }
  return [expr {$direction eq "output" ? "driver" : "load"}]
}

# Borders that a path crosses: the wires on it whose driver and load are in
# different units. Every other step is an arc through one cell, which may
# run from one output of a full adder to another. Every wire delay on the
# path must be zero, or one route where the wire crosses a border once
# routes are added, so that a count that the timer does not confirm is
# returned as unknown.
proc crossings {path route} {
  set count 0
  set previous {}
  if {[catch {get_property $path points} points]} {
    return [unconfirmed $path "points unread: $points"]
  }
  foreach point $points {
    if {[catch {point_values $point} values]} {
      return [unconfirmed $path "point $point unread: $values"]
    }
    lassign $values pin arrival
    set name [get_full_name $pin]
    set unit [unit_of $name]
    set role [pin_role $pin]
    set instance [string range $name 0 [expr {[string last / $name] - 1}]]
    if {$unit eq "" || $role eq "hierarchical"} {
      return [unconfirmed $path "$name is in no unit"]
    }
    if {[llength $previous] > 0} {
      lassign $previous last_name last_unit last_role last_arrival last_instance
      if {$last_role eq "driver" && $role eq "load"} {
        set crossed [expr {$last_unit ne $unit}]
        incr count $crossed
        # A route from an input port is taken in the port's own arrival
        set from_port [expr {[is_port $last_name] && $last_role eq "driver"}]
        set expected [expr {$crossed && $::routed && !$from_port ? $route : 0.0}]
        if {$crossed && $::routed && $from_port && $last_arrival < [input_delay $last_name] + $route - 0.5} {
          return [unconfirmed $path [format "input %s arrives at %.1f ps, before its route" $last_name $last_arrival]]
        }
        set delay [expr {$arrival - $last_arrival}]
        if {abs($delay - $expected) > 0.5} {
          return [unconfirmed $path [format "wire %s to %s takes %.1f ps, not %.1f" $last_name $name $delay $expected]]
        }
      } elseif {$instance eq "" || $instance ne $last_instance} {
        return [unconfirmed $path "step $last_name to $name is neither a wire nor a cell arc"]
      }
    }
    set previous [list $name $unit $role $arrival $instance]
  }
  if {[llength $previous] == 0} {
    return [unconfirmed $path "no points"]
  }
  return $count
}

# Path points are read through their own methods, because get_property
# fails on every point of the 1,024th to 2,047th path end that a run finds.
proc point_values {point} {
  return [list [$point pin] [sta::time_sta_ui [$point arrival]]]
}

# The name unknown is kept free, because a proc of that name would take
# over the handler of undefined commands.
proc unconfirmed {path reason} {
  puts "timing.tcl: borders crossed unknown from [get_full_name [get_property $path startpoint]]: $reason"
  return unknown
}

# Units that a path runs through, in order, the ports of the top counted as
# ports and its cells as the top
proc unit_chain {path} {
  set chain {}
  if {[catch {get_property $path points} points]} {
    return unknown
  }
  foreach point $points {
    if {[catch {point_values $point} values]} {
      return unknown
    }
    set unit [unit_of [get_full_name [lindex $values 0]]]
    if {$unit eq ""} {
      return unknown
    }
    if {[llength $chain] == 0 || [lindex $chain end] ne $unit} {
      lappend chain $unit
    }
  }
  return [join $chain >]
}

proc path_line {path route} {
  return [format "%10.1f %8s %s %s" [get_property $path slack] [crossings $path $route] \
            [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Pins of each border of the border file
set border_names {}
set border_pins [dict create]
set source [open $::env(TIMING_BORDERS) r]
foreach line [split [read $source] "\n"] {
  regsub {#.*} $line {} line
  if {[llength $line] == 0} {
    continue
  }
  lassign $line name pattern
  lappend border_names $name
  dict set border_pins $name [get_pins -quiet $pattern]
}
close $source

# A wire can cross a border from any output of a unit, or into a unit that
# sits inside another through any input. Each such pin must be named by a
# border, or its paths would go unreported, so the ports left out are listed
# and fail the run.
set named [dict create]
dict for {name pins} $border_pins {
  foreach pin $pins {
    dict set named [get_full_name $pin] 1
  }
}
set unbordered [dict create]
dict for {unit cell} $unit_cells {
  set nested 0
  foreach outer [dict keys $unit_cells] {
    if {[string first $outer/ $unit] == 0} {
      set nested 1
    }
  }
  foreach pin [get_pins -of_objects $cell] {
    set name [get_full_name $pin]
    if {[untimed_pin $name] || [dict exists $named $name]} {
      continue
    }
    if {$nested || [get_property $pin direction] eq "output"} {
      regsub {\[[0-9]+\]$} $name {} port
      dict set unbordered $port 1
    }
  }
}
puts $report "=== unbordered"
foreach port [lsort [dict keys $unbordered]] {
  puts $report $port
}
puts $report "=== end"
flush $report
unset named

# =============================================================================
# Budgets
# =============================================================================

# Constraint files are read in an interpreter of their own, in which every
# design command finds nothing, so that only their variables and budget
# tables are kept. The layout file then stops because no unit matches.
proc read_budgets {file} {
  set reader [interp create]
  $reader eval {proc unknown args {return {}}}
  catch {$reader eval [list source $file]}
  set values {}
  foreach name {clock_period clock_uncertainty input_max reset_max route_max} {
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

set top_values    [read_budgets $::env(TIMING_SDC)]
set layout_values [read_budgets $::env(TIMING_BUDGETS)]
foreach {values names} [list $top_values {clock_period clock_uncertainty input_max reset_max} \
                             $layout_values {route_max port_kind port_budget}] {
  foreach name $names {
    if {![dict exists $values $name]} {
      error "timing.tcl: no $name in the constraints"
    }
  }
}
set cycle [expr {[dict get $top_values clock_period] - [dict get $top_values clock_uncertainty]}]
set route [dict get $layout_values route_max]
set input_max [dict get $top_values input_max]
set reset_max [dict get $top_values reset_max]
array set port_kind   [dict get $layout_values port_kind]
array set port_budget [dict get $layout_values port_budget]

# =============================================================================
# Whole design and borders, without routes
# =============================================================================

set routed 0

# report_checks writes to a file only by name, so the channel is closed
# around it
proc append_paths {title args} {
  global paths out_dir
  puts $paths "=== $title"
  close $paths
  report_checks -path_delay max -group_path_count 1 -fields {fanout capacitance} {*}$args >> $out_dir/paths.txt
  set paths [open $out_dir/paths.txt a]
}

proc report_design {section} {
  global report route top
  set worst [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]
  if {[llength $worst] != 1} {
    error "timing.tcl: no timed path in $top"
  }
  set failing [find_timing_paths -path_delay max -slack_max 0 -endpoint_path_count 1 -group_path_count 1000000]
  puts $report "=== $section"
  puts $report [format "%-12s %s" top $top]
  puts $report [format "%-12s %s" worst [path_line [lindex $worst 0] $route]]
  puts $report [format "%-12s %d" failing [llength $failing]]
  puts $report "=== end"
  flush $report
  return $failing
}

# The worst path through the pins of each border is timed whole, from its
# launching register or port to its capturing register or port.
proc report_borders {section title} {
  global report route border_names border_pins
  puts $report "=== $section"
  foreach name $border_names {
    set pins [dict get $border_pins $name]
    if {[llength $pins] == 0} {
      puts $report [format "%-24s %8d %10s %8s %s %s" $name 0 none - - -]
      flush $report
      continue
    }
    set ends [find_timing_paths -path_delay max -through $pins -sort_by_slack -group_path_count 1]
    if {[llength $ends] == 0} {
      puts $report [format "%-24s %8d %10s %8s %s %s" $name [llength $pins] untimed - - -]
      flush $report
      continue
    }
    puts $report [format "%-24s %8d %s" $name [llength $pins] [path_line [lindex $ends 0] $route]]
    flush $report
    append_paths "$title $name" -through $pins
  }
  puts $report "=== end"
  flush $report
}

# Worst path into each macro and out of it, from its own Liberty timing
set macro_cells {}
foreach library $macro_libraries {
  foreach lib_cell [get_lib_cells -quiet $library/*] {
    set name [get_name $lib_cell]
    foreach cell [get_cells -hierarchical -quiet -filter "ref_name == $name" *] {
      lappend macro_cells $cell
    }
  }
}

proc report_macros {section} {
  global report route macro_cells
  puts $report "=== $section"
  foreach cell $macro_cells {
    foreach {side option} {in -to out -from} {
      set ends [find_timing_paths -path_delay max $option $cell -sort_by_slack -group_path_count 1]
      if {[llength $ends] == 0} {
        puts $report [format "%-40s %-3s %10s %8s %s %s" [get_full_name $cell] $side none - - -]
      } else {
        puts $report [format "%-40s %-3s %s" [get_full_name $cell] $side [path_line [lindex $ends 0] $route]]
      }
    }
  }
  puts $report "=== end"
  flush $report
}

# Figure of a unit port from the loads on the far side of its border, which
# have the arrival of the driver because wires are not estimated. For an
# input it is the latest arrival at the border, for an output the time that
# the paths need beyond the border, counted like an output delay. Returns
# the pin count, the worst slack and the figure, or none or untimed and -.
proc port_figure {instance name} {
  global cycle
  set input  [string match i_* $name]
  set inside "^[string map {* {[^/]*} . {\.}} $instance]/"
  set pins   [get_pins -quiet [list $instance/$name "$instance/$name\[*\]"]]
  if {[llength $pins] == 0} {
    return [list 0 none -]
  }
  set worst_slack 1e30
  set figure -1e30
  foreach load [get_fanout -from $pins -pin_levels 1] {
    # Loads are input pins of cells, or output ports of the top
    set load_name [get_full_name $load]
    set port [is_port $load_name]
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
    return [list [llength $pins] untimed -]
  }
  return [list [llength $pins] [format %.1f $worst_slack] [format %.1f $figure]]
}

# Reset rows: the path from the reset port into the reset register, and the
# worst path from that register through the reset port of each unit, with
# the latest arrival there, into the clock gate enables and over all its
# ends. The run stops unless the port leads into exactly one register of the
# top, because every other row starts at that register.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] != 1} {
  error "timing.tcl: $top has no reset port"
}
set reset_ends [find_timing_paths -path_delay max -from $reset_port -endpoint_path_count 1 -group_path_count 2]
if {[llength $reset_ends] != 1} {
  error "timing.tcl: i_rst_n reaches [llength $reset_ends] ends, not one register"
}
set reset_end [get_property [lindex $reset_ends 0] endpoint]
if {[is_port [get_full_name $reset_end]] || [unit_of [get_full_name $reset_end]] ne "top"} {
  error "timing.tcl: i_rst_n ends at [get_full_name $reset_end], not at a register of the top"
}
set reset_register [get_cells -of_objects $reset_end]

set gate_enables {}
foreach lib_cell [get_lib_cells -quiet */ICG*] {
  set name [get_name $lib_cell]
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name == $name" *] {
    foreach pin [get_pins -of_objects $cell] {
      if {[string match */ENA [get_full_name $pin]]} {
        lappend gate_enables $pin
      }
    }
  }
}

# name, pin count, path options, instance whose reset port arrival is shown
set reset_targets [list port 1 [list -from $reset_port] {}]
foreach unit [lsort [array names instance_of]] {
  set pins [get_pins -quiet $instance_of($unit)/i_rst_n]
  lappend reset_targets $unit [llength $pins] [list -from $reset_register -through $pins] $instance_of($unit)
}
lappend reset_targets clock_gates [llength $gate_enables] [list -from $reset_register -to $gate_enables] {} \
                      all         1                      [list -from $reset_register]                     {}

proc report_reset {section title} {
  global report route reset_port reset_register reset_targets
  puts $report "=== $section"
  foreach {name count options instance} $reset_targets {
    set arrival -
    if {$instance ne ""} {
      lassign [port_figure $instance i_rst_n] pins slack figure
      set arrival [expr {$figure eq "-" ? $slack : $figure}]
    }
    if {$count == 0} {
      set line [format "%10s %8s %s %s" none - - -]
    } else {
      set ends [find_timing_paths -path_delay max {*}$options -sort_by_slack -group_path_count 1]
      if {[llength $ends] == 0} {
        set line [format "%10s %8s %s %s" untimed - - -]
      } else {
        set line [path_line [lindex $ends 0] $route]
      }
    }
    puts $report [format "%-14s %8d %s %10s" $name $count $line $arrival]
    flush $report
  }
  puts $report "=== end"
  flush $report
  append_paths "$title port" -from $reset_port
  append_paths "$title register" -from $reset_register
}

puts $report [format "%-12s %.1f" route_ps $route]
report_design design
append_paths "worst path of $top"
report_borders borders "worst path across"
report_macros macros
report_reset reset "worst path from the reset"

# =============================================================================
# Port budgets of the unit layouts
# =============================================================================

# Each port of a unit gets the figure that its layout budget stands for,
# the reset's arrival included. A port that the budgets leave out is listed
# without a budget.
puts $report "=== ports"
foreach unit [array names port_kind] {
  if {![info exists instance_of($unit)]} {
    error "timing.tcl: no instance of $unit"
  }
}
foreach unit [lsort [array names instance_of]] {
  set instance $instance_of($unit)

  # Every port of the netlist, and every port that the budgets name
  set kinds [dict create]
  foreach cell [get_cells -quiet $instance] {
    foreach pin [get_pins -of_objects $cell] {
      set name [lindex [split [get_full_name $pin] /] end]
      regsub {\[[0-9]+\]$} $name {} name
      if {![regexp {^(i_clk|i_[a-z_]*_clk)$} $name]} {
        dict set kinds $name -
      }
    }
  }
  if {[info exists port_kind($unit)]} {
    foreach {name kind} $port_kind($unit) {
      dict set kinds $name $kind
    }
  }

  foreach name [lsort [dict keys $kinds]] {
    # The test enable is left out. It is a static test-mode input, held for
    # a whole test and constant in operation, so its budget bounds no path.
    if {$name eq "i_test_en"} {
      continue
    }
    set kind [dict get $kinds $name]
    set budget [expr {[info exists port_budget($unit.$name)] ? [format %.0f $port_budget($unit.$name)] : "-"}]
    lassign [port_figure $instance $name] count slack figure
    puts $report [format "%-14s %-20s %-14s %6d %10s %10s %8s" $unit $name $kind $count $slack $figure $budget]
    flush $report
  }
}
puts $report "=== end"

# =============================================================================
# Routes
# =============================================================================

# Every wire from a driver in one unit to a load in another, or between a
# unit and a port of the top, gets the delay of one route, so that the timer
# adds a route for each border of every path and its worst slack covers all
# paths, not only the worst of each border. Such a wire leaves the unit of
# its driver through an output of that unit, or enters a unit that sits
# inside the driver's unit through an input, or starts at an input port.
# The clock is not timed here.

set wires   [dict create]
set driver_pins [dict create]
proc add_wires {from} {
  global wires driver_pins
  foreach pin $from {
    if {[untimed_pin [get_full_name $pin]]} {
      continue
    }
    # An output of a cell of the top drives its wire itself
    set drivers {}
    set leaf [expr {![is_port [get_full_name $pin]] && [pin_role $pin] eq "driver"}]
    if {$leaf} {
      set drivers [list $pin]
    } else {
      foreach candidate [get_fanin -to $pin -pin_levels 1] {
        if {[pin_role $candidate] eq "driver"} {
          lappend drivers $candidate
        }
      }
    }
    if {[llength $drivers] == 0} {
      continue
    }
    if {[llength $drivers] > 1} {
      error "timing.tcl: [get_full_name $pin] has [llength $drivers] drivers"
    }
    set driver [get_full_name [lindex $drivers 0]]
    dict set driver_pins $driver [lindex $drivers 0]
    set driver_unit [unit_of $driver]
    if {$driver_unit eq ""} {
      error "timing.tcl: driver $driver is in no unit"
    }
    # The walk from a port or a leaf pin itself stops there, so it starts
    # from the pin's net
    set reach [expr {$leaf || [is_port [get_full_name $pin]] ? [get_nets -of_objects $pin] : $pin}]
    foreach load [get_fanout -from $reach -pin_levels 1] {
      if {[pin_role $load] ne "load"} {
        continue
      }
      set load_name [get_full_name $load]
      set load_unit [unit_of $load_name]
      if {$load_unit eq ""} {
        error "timing.tcl: load $load_name is in no unit"
      }
      if {$load_unit ne $driver_unit} {
        dict set wires $driver $load_name $load
      }
    }
  }
}

dict for {unit cell} $kept {
  set outputs {}
  set inputs  {}
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] eq "output"} {
      lappend outputs $pin
    } else {
      lappend inputs $pin
    }
  }
  add_wires $outputs
  foreach outer [dict keys $kept] {
    if {[string first $outer/ $unit] == 0} {
      add_wires $inputs
      break
    }
  }
}
# Cells of the top itself are buffers that synthesis puts on nets between
# units. They are a place of their own, as the ports are, so a path through
# one takes a route on each side of it.
set outputs {}
foreach cell [get_cells -quiet *] {
  if {![get_property $cell is_hierarchical]} {
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin direction] eq "output"} {
        lappend outputs $pin
      }
    }
  }
}
add_wires $outputs

set inputs {}
foreach port [get_ports *] {
  if {[get_property $port direction] eq "input"} {
    lappend inputs $port
  }
}
add_wires $inputs

# A wire delay from an input port replaces the delay of its driving cell,
# so those ports take the route in their input delay instead.
set wire_count 0
dict for {driver loads} $wires {
  set pin [dict get $driver_pins $driver]
  if {[is_port $driver]} {
    set_input_delay -max [expr {[input_delay $driver] + $route}] -clock core_clock [get_ports $driver]
  } else {
    set_assigned_delay -net -max -from $pin -to [dict values $loads] $route
  }
  incr wire_count [dict size $loads]
}
if {$wire_count == 0} {
  error "timing.tcl: no wire crosses a border"
}
puts $report [format "%-12s %d" routes $wire_count]
set routed 1

# =============================================================================
# Whole design and borders, with routes
# =============================================================================

set failing [report_design routed_design]

# Every end that misses after routes, with the units its worst path crosses
puts $report "=== routed_failing"
foreach path $failing {
  puts $report "[path_line $path $route] [unit_chain $path]"
}
puts $report "=== end"
flush $report
append_paths "least slack after routes of $top"
report_borders routed_borders "least slack after routes across"
report_macros routed_macros
report_reset routed_reset "least slack after routes from the reset"

puts $report [format "%-12s %d" seconds [expr {[clock seconds] - $started}]]
close $report
close $paths
