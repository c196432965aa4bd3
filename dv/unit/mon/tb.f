rtl/eru_pkg.sv
rtl/eru_prbs31.sv
rtl/eru_mon_counter.sv
rtl/eru_mon.sv
dv/unit/tb_util_pkg.sv
dv/unit/mon/tb_mon.sv
