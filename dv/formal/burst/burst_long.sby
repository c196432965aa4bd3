[tasks]
late
reach_late reach_tight: guided

[options]
late: mode prove
reach_late: mode cover
reach_late: depth 70
reach_late: skip 52
reach_tight: mode cover
reach_tight: depth 140
reach_tight: skip 115

[engines]
late: abc pdr
reach_late: smtbmc yices
reach_tight: smtbmc yices

[script]
# Run by dv/formal/prove.py with --job, outside make formal: the late
# switch bound and the covers that need deep traces.
late: read_slang -DFORMAL -DERU_REDUCED -v burst=burst_clock_gate.sv -L burst --top burst_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv burst_check.sv burst_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_train --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_regs
guided: read_slang -DFORMAL -DERU_REDUCED -DBURST_REACH -v burst=burst_clock_gate.sv -L burst --top burst_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv burst_check.sv burst_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_train --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_regs
select -assert-none t:$dlatch
prep -flatten -top burst_proof
cutpoint -blackbox
cutpoint w:u_harness.u_top.u_reconf.u_level_fit.write_entry_r w:u_harness.u_top.u_reconf.u_level_fit.gain_r w:u_harness.u_top.u_reconf.u_level_fit.gain_out_r
cutpoint w:u_harness.u_top.u_reconf.u_transform.seq_entry_r
cutpoint w:u_harness.u_top.u_profile.bank_r w:u_harness.u_top.u_profile.load_high_r w:u_harness.u_top.u_profile.u_ram.u_model.rdata_r
cutpoint w:*u_table.g_bank*.entries_r
chformal -remove c:u_harness.u_top.*
late: chformal -assert -remove c:* c:*a_late_bound %d
late: chformal -cover -remove
late: select -assert-count 1 c:*a_late_bound
guided: chformal -assert -remove
reach_late: chformal -cover -remove c:*c_fit_done c:*c_switch_after_both c:*c_wait_drain c:*c_wait_host c:*c_load_read c:*c_late
reach_tight: chformal -cover -remove c:*c_fit_done c:*c_switch_after_both c:*c_wait_drain c:*c_wait_host c:*c_load_read c:*c_fit_cut c:*c_read_after_save
opt_dff
opt_clean -purge
stat

[files]
rtl/eru.f
dv/formal/top_harness_pkg.sv
dv/formal/top_harness.sv
dv/formal/burst/burst_clock_gate.sv
dv/formal/burst/burst_spec_pkg.sv
dv/formal/burst/burst_check.sv
dv/formal/burst/burst_proof.sv
