+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_if.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_apb_checker.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
dv/formal/egress/egress_check.sv
dv/formal/egress/egress_bind_window.sv
dv/formal/egress/egress_bind_top.sv
dv/formal/epoch/epoch_word_pkg.sv
dv/formal/epoch/epoch_window_check.sv
dv/formal/epoch/epoch_step_check.sv
dv/formal/epoch/epoch_trellis_check.sv
dv/formal/epoch/epoch_merge_check.sv
dv/formal/epoch/epoch_profile_check.sv
dv/formal/reconf/reconf_target_check.sv
dv/formal/reconf/reconf_abandon_check.sv
dv/formal/shadow/shadow_reset_pkg.sv
dv/formal/shadow/shadow_mode_check.sv
dv/formal/burst/burst_spec_pkg.sv
dv/formal/burst/burst_check.sv
