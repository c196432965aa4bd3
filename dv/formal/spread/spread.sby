# Written by jobs.py dv/formal/spread --sizes reduced --directions forward --lengths 2 --steps 1 --depth 6 --name spread

[tasks]
candidate
window

[options]
mode prove
depth 6

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL -DERU_REDUCED -G FORWARD=1 -G STEP=1 -G LENGTH=2 eru_pkg.sv spread_clock_gate.sv eru_acs4.sv eru_trellis.sv spread_harness.sv --top spread_harness
prep -flatten -top spread_harness
chformal -remove c:*u_acs*
candidate: chformal -remove c:*a_reach c:*a_window
window: chformal -remove c:*a_candidate c:*a_pair c:*a_reach
select -assert-min 4 c:*g_step?0?.g_state*.u_acs.metric_r
cutpoint c:*g_step?0?.g_state*.u_acs.metric_r
opt_clean -purge

[files]
rtl/eru_pkg.sv
dv/formal/spread/spread_clock_gate.sv
rtl/eru_acs4.sv
rtl/eru_trellis.sv
dv/formal/spread/spread_harness.sv
