[tasks]
prove
reach reach_fit: guided

[options]
prove: mode prove
reach: mode cover
reach: depth 52
reach_fit: mode cover
reach_fit: depth 122
reach_fit: skip 112

[engines]
prove: abc pdr
reach: smtbmc yices
reach_fit: smtbmc yices

[script]
# The burst proof holds the bounds and the RAM port rules. The late
# switch bound and its cover run in burst_long.sby, outside make formal.
prove: read_slang -DFORMAL -DERU_REDUCED -v burst=burst_clock_gate.sv -L burst --top burst_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv burst_check.sv burst_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_train --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_regs
guided: read_slang -DFORMAL -DERU_REDUCED -DBURST_REACH -v burst=burst_clock_gate.sv -L burst --top burst_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv burst_check.sv burst_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_train --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_regs
select -assert-none t:$dlatch
prep -flatten -top burst_proof
cutpoint -blackbox
cutpoint w:u_harness.u_top.u_reconf.u_level_fit.write_entry_r w:u_harness.u_top.u_reconf.u_level_fit.gain_r w:u_harness.u_top.u_reconf.u_level_fit.gain_out_r
cutpoint w:u_harness.u_top.u_reconf.u_transform.seq_entry_r
cutpoint w:u_harness.u_top.u_profile.bank_r w:u_harness.u_top.u_profile.load_high_r w:u_harness.u_top.u_profile.u_ram.u_model.rdata_r
cutpoint w:*u_table.g_bank*.entries_r
chformal -remove c:u_harness.u_top.*
chformal -remove c:*a_save_data c:*a_host_save_data c:*a_late_bound
guided: chformal -assert -remove
reach: chformal -cover -remove c:*c_late c:*c_fit_done c:*c_fit_cut c:*c_read_after_save
reach_fit: chformal -cover -remove c:*c_late c:*c_fit_cut c:*c_read_after_save c:*c_switch_after_both c:*c_wait_drain c:*c_wait_host c:*c_load_read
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
