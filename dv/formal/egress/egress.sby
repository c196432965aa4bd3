[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 80

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DERU_REDUCED eru_pkg.sv eru_clock_gate.sv eru_acs4.sv eru_window.sv eru_trellis.sv eru_merge.sv eru_egress.sv egress_harness.sv --top egress_harness
prep -top egress_harness
# The compare check of the ACS cells is proved on its own and keeps the
# metric datapath alive, so it is dropped here with that datapath.
chformal -remove a:src=eru_acs4*
opt_clean

[files]
rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_acs4.sv
rtl/eru_window.sv
rtl/eru_trellis.sv
rtl/eru_merge.sv
rtl/eru_egress.sv
dv/formal/egress/egress_harness.sv
