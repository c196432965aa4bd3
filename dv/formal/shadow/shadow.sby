[options]
mode prove
depth 4

[engines]
smtbmc yices
abc pdr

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
