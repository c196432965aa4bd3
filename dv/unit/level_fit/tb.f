rtl/eru_pkg.sv
rtl/eru_level_fit.sv
dv/unit/tb_util_pkg.sv
dv/unit/level_fit/tb_level_fit.sv
