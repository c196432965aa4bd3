rtl/eru_pkg.sv
rtl/eru_ram_model.sv
rtl/eru_ram.sv
rtl/eru_profile.sv
dv/unit/tb_util_pkg.sv
dv/unit/profile/tb_profile.sv
