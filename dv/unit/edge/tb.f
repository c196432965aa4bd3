rtl/eru_pkg.sv
rtl/eru_ingress.sv
rtl/eru_window.sv
rtl/eru_egress.sv
dv/unit/tb_util_pkg.sv
dv/unit/edge/tb_edge.sv
dv/formal/egress/egress_check.sv
dv/formal/egress/egress_bind_window.sv
dv/formal/epoch/epoch_window_check.sv
