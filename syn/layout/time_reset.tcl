# =============================================================================
# time_reset.tcl : time the reset once placement has buffered it
# =============================================================================

unset_path_exceptions -from [get_ports i_rst_n]
