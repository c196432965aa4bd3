[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 80

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices

[script]
# Burst mode is off, so the profile store and the level fit are black boxes.
read_slang -DFORMAL -DERU_REDUCED --top shadow_proof -f rtl/eru.f shadow_reset_pkg.sv shadow_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_train --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_profile --blackboxed-module eru_level_fit
prep -flatten -top shadow_proof
cutpoint -blackbox
cutpoint w:*u_table.g_bank*.entries_r
chformal -remove c:u_top.*
opt_dff
opt_clean -purge
stat

[files]
rtl/eru.f
dv/formal/shadow/shadow_reset_pkg.sv
dv/formal/shadow/shadow_proof.sv
