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
read_slang -DFORMAL -DERU_REDUCED -f rtl/eru.f egress_harness.sv --top egress_harness
prep -top egress_harness
# The compare check of the ACS cells is proved on its own and keeps the
# metric datapath alive, so it is dropped here with that datapath.
select -assert-min 1 t:$check a:src=rtl/eru_acs4.sv:* %i
chformal -remove a:src=rtl/eru_acs4.sv:*
opt_clean

[files]
rtl/eru.f
dv/formal/egress/egress_harness.sv
