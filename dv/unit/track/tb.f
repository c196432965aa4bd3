rtl/eru_pkg.sv
rtl/eru_track.sv
dv/unit/tb_util_pkg.sv
dv/unit/track/tb_track.sv
