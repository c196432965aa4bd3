[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 45

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DFORMAL -DERU_REDUCED --top shadow_proof eru_pkg.sv eru_clock_gate.sv eru_regs.sv eru_table.sv eru_reconf.sv shadow_proof.sv
prep -flatten -top shadow_proof
cutpoint w:*u_table.g_bank*.entries_r
chformal -remove c:u_* c:g_block*
opt_dff
opt_clean -purge
stat

[files]
rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_regs.sv
rtl/eru_table.sv
rtl/eru_reconf.sv
dv/formal/shadow/shadow_proof.sv
