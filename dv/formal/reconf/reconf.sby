[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 250

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DFORMAL -DERU_REDUCED --top reconf_proof eru_pkg.sv eru_clock_gate.sv eru_table.sv eru_prbs31.sv eru_train_divide.sv eru_train.sv eru_reconf.sv reconf_proof.sv
prep -flatten -top reconf_proof
cutpoint w:*u_table.g_bank*.entries_r
cutpoint w:u_train.lock w:u_train.timeout w:u_train.count_full w:u_train.group_failed w:u_train.word_valid_r w:u_train.word_usable_r
chformal -remove c:u_* c:g_block*
opt_dff
opt_clean -purge
stat

[files]
rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_table.sv
rtl/eru_prbs31.sv
rtl/eru_train_divide.sv
rtl/eru_train.sv
rtl/eru_reconf.sv
dv/formal/reconf/reconf_proof.sv
