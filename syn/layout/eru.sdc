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

# Ports of the equalizer itself get a quarter of the period, as in the
# synthesis constraints.
set host_budget      [expr {0.25 * $clock_period}]

# Logic between a register and the unit boundary in a neighbour, slow
# corner. The ACS add is that of the backward trellis after layout and the
# merge sum that of merge synthesis. The RAM read is the clock to output
# delay of the profile macro's Liberty model. The other figures are
# estimates read from the RTL of the neighbour, not timed.
array set logic {
  register           0
  gate               150
  bank_select        150
  acs_add            1350
  merge_sum          1600
  register_read      500
  host_decode        500
  write_select       200
  table_write        400
  track_update       700
  tap_use            800
  ram_read           220
}

# Arrival of each input kind after the launching clock edge, and the time
# each output kind must leave before the capturing edge. A chain through
# several units adds a route for each hop. A burst flag reaches the
# sequencer's switch decision through the top and the profile store's
# status, which are two hops.
array set arrival [list \
  register      [expr {$launch_max + $route_max}] \
  tree          [expr {$launch_max + $tree_max}] \
  host          $host_budget \
  gate          [expr {$launch_max + $logic(gate) + $route_max}] \
  bank_select   [expr {$launch_max + $logic(bank_select) + $route_max}] \
  events        [expr {$launch_max + 2 * $logic(gate) + $route_max}] \
  host_write    [expr {$host_budget + $logic(host_decode) + $route_max}] \
  track_write   [expr {$launch_max + $logic(track_update) + $route_max}] \
  track_applied [expr {$launch_max + $logic(bank_select) + $logic(gate) + 2 * $route_max
                       + $logic(gate) + $route_max}] \
  track_request [expr {$launch_max + $logic(gate) + $route_max + $logic(gate) + $route_max}] \
  table_write   [expr {$host_budget + $logic(host_decode) + $route_max + $logic(write_select) + $route_max}] \
  table_ctrl    [expr {$launch_max + $logic(bank_select) + $route_max + 2 * $logic(gate) + $route_max}] \
  ram_read      [expr {$logic(ram_read) + $logic(gate) + $route_max}] \
  flag_status   [expr {$launch_max + $logic(gate) + $route_max + $logic(gate) + $route_max}] \
  switch        [expr {$launch_max + $logic(gate) + $route_max + $logic(gate) + $route_max
                       + 2 * $logic(gate) + $route_max}] \
]

array set required [list \
  register      [expr {$route_max + $capture_setup}] \
  host          $host_budget \
  gate          [expr {$route_max + $logic(gate) + $capture_setup}] \
  acs_add       [expr {$route_max + $logic(acs_add) + $capture_setup}] \
  merge_sum     [expr {$route_max + $logic(merge_sum) + $capture_setup}] \
  register_read [expr {$route_max + $logic(register_read) + $host_budget}] \
  write_ready   [expr {$route_max + $logic(gate) + $host_budget}] \
  table_write   [expr {$route_max + $logic(table_write) + $capture_setup}] \
  write_request [expr {$route_max + $logic(write_select) + $route_max + $logic(table_write) + $capture_setup}] \
  trainer_idle  [expr {$route_max + $logic(gate) + $route_max + $logic(write_select) + $route_max
                       + $logic(table_write) + $capture_setup}] \
  table_info    [expr {$route_max + $logic(gate) + $route_max + $logic(write_select) + $route_max
                       + $logic(table_write) + $capture_setup}] \
  config        [expr {$route_max + $logic(track_update) + $route_max + $logic(write_select) + $route_max
                       + $logic(table_write) + $capture_setup}] \
  tap           [expr {$route_max + $logic(tap_use) + $capture_setup}] \
]

# =============================================================================
# Drivers and receivers
# =============================================================================

# Inputs take a key of the arrival table and outputs one of the required
# table, for the worst neighbour on the port. The clock ports are not listed.
array set port_kind {
  eru_regs {
    i_rst_n             tree
    i_psel              host
    i_penable           host
    i_pwrite            host
    i_paddr             host
    i_pwdata            host
    i_pstrb             host
    i_pprot             host
    i_host_write_ready  gate
    i_banks             register
    i_table_info        bank_select
    i_reconf_status     gate
    i_profile_status    flag_status
    i_train_status      gate
    i_mon_counters      gate
    i_mon_locked        gate
    i_ingress_los       register
    i_ingress_stuck     register
    i_ingress_level_fail register
    i_events            events
    o_cfg               config
    o_pready            host
    o_prdata            host
    o_pslverr           host
    o_irq               host
    o_host_req          gate
    o_host_write        write_request
  }
  eru_ingress {
    i_rst_n             tree
    i_adc_valid         host
    i_adc_los           host
    i_adc_burst         host
    i_adc_data          host
    i_cfg               register
    o_valid             gate
    o_samples           gate
    o_flags             gate
    o_flag              gate
    o_clip_count        gate
    o_flush             gate
    o_los               register_read
    o_stuck             register_read
    o_level_fail        register_read
    o_level             table_info
    o_events            gate
  }
  eru_window {
    i_rst_n             tree
    i_valid             register
    i_samples           register
    i_flags             register
    i_flush             register
    i_table_info        bank_select
    i_acquired          register
    i_burst_profile     register
    o_blocks            register
    o_tag               gate
  }
  eru_table {
    i_rst_n             tree
    i_test_en           tree
    i_write             table_write
    i_ctrl              table_ctrl
    i_prefetch          register
    i_result            register
    o_banks             register_read
    o_epochs            register
    o_info              table_info
  }
  eru_bmu {
    i_rst_n             tree
    i_test_en           tree
    i_blocks            register
    i_tag               register
    i_table_write       table_write
    i_table_ctrl        table_ctrl
    i_prefetch          register
    i_result            register
    o_banks             register_read
    o_table_info        table_info
    o_bm                acs_add
    o_step_tags         register
    o_tag               register
  }
  eru_bmu_step {
    i_rst_n             tree
    i_test_en           tree
    i_banks             register
    i_epochs            register
    i_valid             register
    i_bank              register
    i_mode              register
    i_l                 register
    i_samples           register
    o_bm                acs_add
    o_tag               register
  }
  eru_trellis {
    i_rst_n             tree
    i_test_en           tree
    i_bm                register
    i_step_tags         register
    i_tag               register
    o_metrics           merge_sum
    o_survivors         register
    o_tag               merge_sum
  }
  eru_merge {
    i_rst_n             tree
    i_fwd_metrics       register
    i_fwd_survivors     register
    i_bwd_metrics       register
    i_bwd_survivors     register
    i_tag               register
    o_bits              gate
    o_tag               gate
  }
  eru_egress {
    i_rst_n             tree
    i_bits              register
    i_tag               register
    o_dec_valid         host
    o_dec_squelch       host
    o_dec_burst         host
    o_dec_epoch         host
    o_dec_data          host
    o_tap               tap
  }
  eru_reconf {
    i_rst_n             tree
    i_cfg               register
    i_host_req          register
    i_table_info        bank_select
    i_host_write        host_write
    i_load_request      gate
    i_track_request     track_request
    i_track_write       track_write
    i_banks             register
    i_flag              gate
    i_burst_profile     register
    i_profile_status    flag_status
    i_level             register
    i_profile_write     ram_read
    i_profile_done      gate
    o_host_write_ready  write_ready
    o_load_grant        gate
    o_track_applied     gate
    o_table_write       table_write
    o_table_ctrl        table_write
    o_status            register_read
    o_serve             gate
    o_target_mode       gate
    o_mode_restart      gate
    o_switch            table_write
    o_save              table_write
    o_save_valid        gate
    o_profile_cmd       table_write
    o_track_reload      table_write
    o_burst_events      gate
    o_events            gate
  }
  eru_profile {
    i_rst_n             tree
    i_cfg               register
    i_announce_valid    host
    i_announce_profile  host
    i_flag              gate
    i_switch            switch
    i_save              switch
    i_save_valid        register
    i_cmd               table_write
    i_banks             register
    i_table_info        bank_select
    o_burst_profile     table_info
    o_prefetch          table_write
    o_status            write_request
    o_write             write_request
    o_done              table_info
  }
  eru_train {
    i_rst_n             tree
    i_cfg               register
    i_tap               register
    i_table_info        bank_select
    i_retrain           register
    i_load_grant        gate
    i_load_done         gate
    i_target_mode       table_ctrl
    i_mode_restart      register
    o_load_request      gate
    o_result            table_write
    o_status            register_read
    o_track_hold        trainer_idle
    o_events            gate
  }
  eru_track {
    i_rst_n             tree
    i_cfg               register
    i_tap               register
    i_table_info        bank_select
    i_train_hold        table_ctrl
    i_reload            gate
    i_banks             register
    i_staging           register
    i_serve             gate
    i_table_write       table_write
    i_applied           track_applied
    o_write             write_request
    o_commit_request    gate
  }
  eru_mon {
    i_rst_n             tree
    i_cfg               register
    i_snapshot          register
    i_tap               register
    i_banks             register
    i_clip_valid        register
    i_clip_count        register
    i_burst_events      switch
    o_counters          register_read
    o_locked            register_read
    o_events            gate
  }
}

# Ports whose neighbours need more than their kind allows, from the
# whole-path timing of the shipped top: the latest arrival at an input, and
# the time that the paths need beyond an output. The top is timed without
# wires, so one route is added to each figure. An entry keeps the figure of
# the run that set it while later runs give less.
array set top_need {
  eru_bmu.i_table_ctrl         1144
  eru_bmu.o_table_info         1906
  eru_bmu.o_tag                1351
  eru_bmu_step.i_samples        339
  eru_egress.i_tag              502
  eru_egress.o_tap             1259
  eru_ingress.i_cfg             501
  eru_ingress.o_clip_count     1750
  eru_ingress.o_flag           1344
  eru_ingress.o_flags          1483
  eru_ingress.o_flush          1329
  eru_ingress.o_valid          1775
  eru_merge.i_bwd_metrics       365
  eru_merge.i_fwd_metrics       376
  eru_merge.o_tag               547
  eru_mon.i_tap                 750
  eru_profile.o_burst_profile  1406
  eru_profile.o_status         1273
  eru_reconf.i_profile_write    717
  eru_reconf.i_track_write     1326
  eru_reconf.o_burst_events     566
  eru_reconf.o_events           568
  eru_reconf.o_load_grant       529
  eru_reconf.o_mode_restart     537
  eru_reconf.o_save             663
  eru_reconf.o_switch           677
  eru_reconf.o_table_ctrl       958
  eru_reconf.o_track_applied    610
  eru_reconf.o_track_reload     928
  eru_regs.i_events            1157
  eru_regs.i_reconf_status      801
  eru_regs.o_host_req          1373
  eru_regs.o_host_write        1192
  eru_table.i_ctrl             1144
  eru_table.o_info             1906
  eru_track.i_applied          1308
  eru_track.i_reload            658
  eru_track.i_serve            1453
  eru_track.i_tap               750
  eru_track.o_commit_request   1045
  eru_train.i_load_done         463
  eru_train.i_load_grant       1031
  eru_train.i_tap               750
  eru_train.o_load_request     1026
  eru_window.o_tag              503
}

# Inputs whose estimate of their kind is replaced by the latest arrival that
# the whole-path timing of the top measures, plus one route. The host write
# reaches the sequencer earlier than the host decode estimate says, and the
# feed-through from it to the table control must also meet the top's need
# after o_table_ctrl.
array set top_arrival {
  eru_reconf.i_host_write       815
}

# Budget of each port, that of its kind unless the top needs more
foreach candidate [array names port_kind] {
  foreach {name kind} $port_kind($candidate) {
    if {[string match i_* $name]} {
      if {![info exists arrival($kind)]} {
        error "eru.sdc: unknown input kind $kind of $candidate $name"
      }
      set budget $arrival($kind)
    } else {
      if {![info exists required($kind)]} {
        error "eru.sdc: unknown output kind $kind of $candidate $name"
      }
      set budget $required($kind)
    }
    if {[info exists top_arrival($candidate.$name)]} {
      set budget [expr {$top_arrival($candidate.$name) + $route_max}]
    }
    if {[info exists top_need($candidate.$name)]} {
      set budget [expr {max($budget, $top_need($candidate.$name) + $route_max)}]
    }
    set port_budget($candidate.$name) $budget
  }
}
foreach key [concat [array names top_need] [array names top_arrival]] {
  if {![info exists port_budget($key)]} {
    error "eru.sdc: no port $key for the need of the top"
  }
}

# The unit is the one whose ports are exactly those of the design
set design_ports [delete_from_list [concat [all_inputs] [all_outputs]] [get_ports -quiet {i_clk i_*_clk}]]
set units {}
foreach candidate [lsort [array names port_kind]] {
  set matched {}
  foreach {name kind} $port_kind($candidate) {
    set ports [get_ports -quiet [list $name "$name\[*\]"]]
    if {[llength $ports] == 0} {
      set matched {}
      break
    }
    set matched [concat $matched $ports]
  }
  if {[llength $matched] > 0 && [llength [delete_from_list $design_ports $matched]] == 0} {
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

# Delays count from the clock pin of the register behind the first output
# that comes straight from one register, so that they follow the tree at
# every corner as the neighbour's registers do. A virtual clock cannot stand
# in, because its latency is the same at every corner. Synthesis times ideal
# clocks, where the reference changes nothing, and its script sets
# for_synthesis to leave it out.
set reference {}
if {![info exists ::for_synthesis]} {
  foreach {name kind} $port_kind($unit) {
    if {![string match o_* $name]} {
      continue
    }
    foreach port [get_ports -quiet [list $name "$name\[*\]"]] {
      set start [get_fanin -to $port -startpoints_only -flat]
      if {[llength $start] == 1 && [llength [get_ports -quiet [get_full_name $start]]] == 0} {
        set reference [list -reference_pin $start]
        break
      }
    }
    if {[llength $reference] > 0} {
      break
    }
  }
  # A unit whose outputs all pass through logic takes the clock pin of its
  # first register, which the balanced tree puts at the same latency.
  if {[llength $reference] == 0} {
    set clock_pins [all_registers -edge_triggered -clock_pins]
    if {[llength $clock_pins] == 0} {
      error "eru.sdc: $unit has no register to count port delays from"
    }
    set reference [list -reference_pin [lindex $clock_pins 0]]
  }
}

foreach {name kind} $port_kind($unit) {
  set ports [get_ports -quiet [list $name "$name\[*\]"]]
  if {[llength $ports] == 0} {
    error "eru.sdc: $unit has no port $name"
  }
  set covered [concat $covered $ports]

  if {[string match i_* $name]} {
    set_input_delay -max $port_budget($unit.$name) -clock core_clock {*}$reference $ports
    set_input_delay -min $launch_min     -clock core_clock {*}$reference $ports
    set_driving_cell -lib_cell $driving_cell -pin Y $ports
  } else {
    set_output_delay -max $port_budget($unit.$name) -clock core_clock {*}$reference $ports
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
