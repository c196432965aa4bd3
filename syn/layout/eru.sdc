# =============================================================================
# eru.sdc : unit clock and port budgets for layout
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

set clock_period 2572

# A unit laid out alone may take gated copies of the core clock on ports of
# its own (i_add_clk and i_select_clk of the ACS cell), and these carry the
# same clock.
set clock_ports [get_ports -quiet {i_clk i_*_clk}]
create_clock -name core_clock -period $clock_period $clock_ports

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold  10 [all_clocks]

# =============================================================================
# Budgets
# =============================================================================

# Launching register, clock to output, slow and fast corner
set launch_max       80
set launch_min       30

# Route between units at the top level, repeated, slow corner. The shortest
# route is taken as zero.
set route_max        200

# Capturing register
set capture_setup    30
set capture_hold     10

# Reset and test enable, which fan out over the whole equalizer
set tree_max         600

# Logic that the receiving unit has in front of its first register, slow
# corner, as that unit is built now. The ACS add is that of the backward
# trellis after layout, which has the longer path of the two directions, and
# the merge sum is that of merge synthesis, for the metrics and for the L of
# the tag alike. A port that goes straight into a register has none.
array set logic {
  register           0
  acs_add            1350
  merge_sum          1600
}

# =============================================================================
# Drivers and receivers
# =============================================================================

# Input kinds: register (driven straight from a register of the neighbour)
# and tree. Output kinds: a key of the logic table.
array set port_kind {
  eru_bmu_step {
    i_rst_n          tree
    i_test_en        tree
    i_banks          register
    i_epochs         register
    i_valid          register
    i_bank           register
    i_l              register
    i_samples        register
    o_bm             acs_add
    o_tag            register
  }
  eru_trellis {
    i_rst_n          tree
    i_test_en        tree
    i_bm             register
    i_step_tags      register
    i_tag            register
    o_metrics        merge_sum
    o_survivors      register
    o_tag            merge_sum
  }
}

# The unit is the one whose ports are all in the design
set units {}
foreach candidate [lsort [array names port_kind]] {
  set present 1
  foreach {name kind} $port_kind($candidate) {
    if {[llength [get_ports -quiet [list $name "$name\[*\]"]]] == 0} {
      set present 0
    }
  }
  if {$present} {
    lappend units $candidate
  }
}
if {[llength $units] != 1} {
  error "eru.sdc: the ports fit [llength $units] units of the table"
}
set unit [lindex $units 0]

# =============================================================================
# Port delays
# =============================================================================

set driving_cell BUFx2_ASAP7_75t_R
set output_load  2.0
set covered      $clock_ports

# Delays count from the clock pin of the register behind the unit's first
# output, so that they follow the tree at every corner as the neighbour's
# registers do. A virtual clock cannot stand in, because its latency is the
# same at every corner. Synthesis times ideal clocks, where the reference
# changes nothing, and its script sets for_synthesis to leave it out.
set reference {}
if {![info exists ::for_synthesis]} {
  set first [lsearch -inline -glob [dict keys $port_kind($unit)] o_*]
  set start [get_fanin -to [lindex [get_ports -quiet [list $first "$first\[*\]"]] 0] \
               -startpoints_only -flat]
  if {[llength $start] != 1 || [llength [get_ports -quiet [get_full_name $start]]] > 0} {
    error "eru.sdc: $first of $unit does not come straight from one register"
  }
  set reference [list -reference_pin $start]
}

foreach {name kind} $port_kind($unit) {
  set ports [get_ports -quiet [list $name "$name\[*\]"]]
  if {[llength $ports] == 0} {
    error "eru.sdc: $unit has no port $name"
  }
  set covered [concat $covered $ports]

  if {[string match i_* $name]} {
    switch -- $kind {
      register { set input_max [expr {$launch_max + $route_max}] }
      tree     { set input_max [expr {$launch_max + $tree_max}] }
      default  { error "eru.sdc: unknown input kind $kind" }
    }
    set_input_delay -max $input_max  -clock core_clock {*}$reference $ports
    set_input_delay -min $launch_min -clock core_clock {*}$reference $ports
    set_driving_cell -lib_cell $driving_cell -pin Y $ports
  } else {
    set output_max [expr {$logic($kind) + $route_max + $capture_setup}]
    set_output_delay -max $output_max             -clock core_clock {*}$reference $ports
    set_output_delay -min [expr {-$capture_hold}] -clock core_clock {*}$reference $ports
    set_load $output_load $ports
  }
}

set missing [delete_from_list [concat [all_inputs] [all_outputs]] $covered]
if {[llength $missing] > 0} {
  error "eru.sdc: no budget for [get_full_name [lindex $missing 0]] of $unit"
}

# =============================================================================
# Exceptions
# =============================================================================

# The reset is not buffered before placement, so it stays untimed until then.
# The layout takes this exception back once the cells are placed.
set_false_path -from [get_ports i_rst_n]
