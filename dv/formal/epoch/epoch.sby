[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 40

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DFORMAL -DERU_REDUCED --blackboxed-module eru_acs4 --top epoch_proof eru_pkg.sv eru_clock_gate.sv eru_table.sv eru_window.sv eru_bmu_step.sv eru_bmu.sv eru_acs4.sv eru_trellis.sv eru_merge.sv eru_egress.sv eru_reconf.sv epoch_proof.sv
prep -flatten -top epoch_proof
cutpoint w:*u_table.g_bank*.entries_r
chformal -remove c:u_* c:g_block*
opt_dff
opt_clean -purge
stat

[files]
rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_table.sv
rtl/eru_window.sv
rtl/eru_bmu_step.sv
rtl/eru_bmu.sv
rtl/eru_acs4.sv
rtl/eru_trellis.sv
rtl/eru_merge.sv
rtl/eru_egress.sv
rtl/eru_reconf.sv
dv/formal/epoch/epoch_proof.sv
