rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_table.sv
rtl/eru_regs.sv
rtl/eru_reconf.sv
dv/unit/reconf/tb_reconf.sv
