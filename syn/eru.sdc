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

# The reset is left untimed until it has been buffered by placement, so
# only data pins get delays here.
set data_inputs [delete_from_list [all_inputs] [concat $clock_ports [get_ports -quiet i_rst_n]]]

set_input_delay  -max $input_max  -clock core_clock $data_inputs
set_input_delay  -min $input_min  -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs
set_load $output_load [all_outputs]

# =============================================================================
# Design rules
# =============================================================================

# The library's own transition limit, set on the design so that synthesis
# also buffers the nets that run between kept units, where a small driver
# in one unit can meet a wide fan-out in the next.
set_max_transition 320 [current_design]
