[tasks]
cover
prove

[options]
cover: mode cover
cover: depth 80
cover: cover_assert on
prove: mode prove
prove: depth 4

# The cover task runs first, and every trace it writes is checked against
# the assertions (cover_assert). A fault that shows only once a word has
# crossed the pipeline lies deeper than the basecase of the induction, so it
# ends there in a counterexample from reset. Yices reaches the covers and
# checks their traces in a third of the time that Bitwuzla takes.
[engines]
cover: smtbmc yices
prove: smtbmc bitwuzla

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
