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
