rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_table.sv
rtl/eru_regs.sv
rtl/eru_reconf_transform.sv
rtl/eru_level_fit.sv
rtl/eru_reconf_burst.sv
rtl/eru_reconf.sv
dv/unit/tb_util_pkg.sv
dv/unit/reconf/tb_reconf.sv
dv/formal/reconf/reconf_target_check.sv
dv/formal/reconf/reconf_abandon_check.sv
dv/formal/shadow/shadow_reset_pkg.sv
dv/formal/shadow/shadow_mode_check.sv
