[tasks]
prove reach: reduced
full full_reach: shipped

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 250
full: mode prove
full: depth 4
full_reach: mode cover
full_reach: depth 112

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices
full: smtbmc yices
full: abc pdr
full_reach: smtbmc yices

[script]
# The full-size tasks read the shipped sizes. Burst mode is free. The
# profile store and the level fit are black boxes, so flags, prefetches,
# RAM state and their shadow writes are free. The register file is a black
# box too, which leaves BURST_CTRL, every request and the host shadow write
# free. The trainer's result buffer is a black box, so an install may be
# requested whenever the trainer is in its load state, whatever the divide
# left.
reduced: read_slang -DFORMAL -DERU_REDUCED --top reconf_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv reconf_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_profile --blackboxed-module eru_level_fit --blackboxed-module eru_regs --blackboxed-module eru_train_result
shipped: read_slang -DFORMAL --top reconf_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv reconf_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_profile --blackboxed-module eru_level_fit --blackboxed-module eru_regs --blackboxed-module eru_train_result
prep -flatten -top reconf_proof
cutpoint -blackbox
cutpoint w:*u_table.g_bank*.entries_r
cutpoint w:u_harness.u_top.u_train.check w:u_harness.u_top.u_train.count_full w:u_harness.u_top.u_train.word_valid_r w:u_harness.u_top.u_train.word_usable_r
chformal -remove c:u_harness.u_top.*
opt_dff
opt_clean -purge
stat

[files]
rtl/eru.f
dv/formal/top_harness_pkg.sv
dv/formal/top_harness.sv
dv/formal/burst/burst_spec_pkg.sv
dv/formal/reconf/reconf_proof.sv
