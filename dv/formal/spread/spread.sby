[tasks]
forward
backward

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
forward: read_slang -DFORMAL -DERU_REDUCED -G FORWARD=1 eru_pkg.sv spread_clock_gate.sv eru_acs4.sv eru_trellis.sv spread_harness.sv --top spread_harness
backward: read_slang -DFORMAL -DERU_REDUCED -G FORWARD=0 eru_pkg.sv spread_clock_gate.sv eru_acs4.sv eru_trellis.sv spread_harness.sv --top spread_harness
prep -top spread_harness

[files]
rtl/eru_pkg.sv
dv/formal/spread/spread_clock_gate.sv
rtl/eru_acs4.sv
rtl/eru_trellis.sv
dv/formal/spread/spread_harness.sv
