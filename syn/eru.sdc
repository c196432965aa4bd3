# =============================================================================
# eru.sdc : core clock and port delays, ASAP7
# =============================================================================

# =============================================================================
# Budget
# =============================================================================

set clock_period      2572
set clock_uncertainty 50
set input_max         [expr {0.25 * $clock_period}]
set input_min         20
set output_max        [expr {0.25 * $clock_period}]
set output_min        0
set output_load       2.0
set driving_cell      BUFx2_ASAP7_75t_R

# The reset takes the port budget of the interface specification at the
# top, where it enters the reset register, and a unit synthesized alone takes
# the launch and tree budget that the unit layouts assume at its reset port.
# The two are the same figures.
set reset_launch_max  80
set reset_launch_min  30
set reset_tree_max    600
set reset_max         [expr {$reset_launch_max + $reset_tree_max}]
set reset_min         $reset_launch_min

# =============================================================================
# Clock
# =============================================================================

# A unit synthesized alone may take gated copies of the core clock on ports
# of its own (i_add_clk and i_select_clk of the ACS cell), and these carry
# the same clock.
set clock_ports [get_ports -quiet {i_clk i_*_clk}]
create_clock -name core_clock -period $clock_period $clock_ports
set_clock_uncertainty -setup $clock_uncertainty [get_clocks core_clock]

# =============================================================================
# Ports
# =============================================================================

set reset_ports [get_ports -quiet i_rst_n]
set data_inputs [delete_from_list [all_inputs] [concat $clock_ports $reset_ports]]

set_input_delay  -max $input_max  -clock core_clock $data_inputs
set_input_delay  -min $input_min  -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs
set_load $output_load [all_outputs]

# The ACS cell has no reset port
if {[llength $reset_ports] > 0} {
  set_input_delay  -max $reset_max -clock core_clock $reset_ports
  set_input_delay  -min $reset_min -clock core_clock $reset_ports
  set_driving_cell -lib_cell $driving_cell -pin Y $reset_ports
}

# =============================================================================
# Design rules
# =============================================================================

# The library's own transition limit, set on the design so that synthesis
# also buffers the nets that run between kept units, where a small driver
# in one unit can meet a wide fan-out in the next.
set_max_transition 320 [current_design]
