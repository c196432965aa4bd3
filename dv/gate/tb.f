+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_if.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_apb_checker.sv
dv/gate/tb_cover_netlist.sv
dv/tb/tb_top.sv
