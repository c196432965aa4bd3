[options]
mode prove

[engines]
abc pdr

[script]
# The burst proof's harness with the bank entries kept, for the rows that a
# switch's save and a host SAVE write. Every other data cut and every black
# box of the burst proof stays, and only the two data assertions are kept.
read_slang -DFORMAL -DERU_REDUCED -v burst=burst_clock_gate.sv -L burst --top burst_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv burst_spec_pkg.sv burst_check.sv burst_proof.sv --blackboxed-module eru_ingress --blackboxed-module eru_window --blackboxed-module eru_bmu_step --blackboxed-module eru_trellis --blackboxed-module eru_merge --blackboxed-module eru_egress --blackboxed-module eru_train --blackboxed-module eru_track --blackboxed-module eru_mon --blackboxed-module eru_regs
select -assert-none t:$dlatch
prep -flatten -top burst_proof
cutpoint -blackbox
cutpoint w:u_harness.u_top.u_reconf.u_level_fit.write_entry_r w:u_harness.u_top.u_reconf.u_level_fit.gain_r w:u_harness.u_top.u_reconf.u_level_fit.gain_out_r
cutpoint w:u_harness.u_top.u_reconf.u_transform.seq_entry_r
cutpoint w:u_harness.u_top.u_profile.bank_r w:u_harness.u_top.u_profile.load_high_r w:u_harness.u_top.u_profile.u_ram.u_model.rdata_r
chformal -remove c:u_harness.u_top.*
chformal -assert -remove c:* c:*a_save_data c:*a_host_save_data %u %d
chformal -cover -remove
select -assert-count 2 c:*a_save_data c:*a_host_save_data %u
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
