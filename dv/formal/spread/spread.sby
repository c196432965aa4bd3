# Written by jobs.py dv/formal/spread --sizes reduced --directions forward --lengths 2 --steps 1 --depth 6 --cover --name spread

[tasks]
candidate
window
pam4

[options]
candidate: mode prove
window: mode prove
pam4: mode cover
depth 6

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL -DERU_REDUCED -G FORWARD=1 -G STEP=1 -G LENGTH=2 -v spread=spread_clock_gate.sv -L spread -f rtl/eru.f spread_harness.sv --top spread_harness
select -assert-none t:$dlatch
prep -flatten -top spread_harness
chformal -remove c:*u_acs*
candidate: chformal -remove c:*a_reach c:*a_window
window: chformal -remove c:*a_candidate c:*a_pair c:*a_reach
pam4: chformal -assert -remove
select -assert-min 4 c:*g_step?0?.g_state*.u_acs.metric_r
cutpoint c:*g_step?0?.g_state*.u_acs.metric_r
opt_clean -purge

[files]
rtl/eru.f
dv/formal/spread/spread_clock_gate.sv
dv/formal/spread/spread_harness.sv
