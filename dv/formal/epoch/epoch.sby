[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 44

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DFORMAL -DERU_REDUCED --blackboxed-module eru_acs4 --top epoch_proof eru_pkg.sv eru_clock_gate.sv eru_regs.sv eru_ingress.sv eru_window.sv eru_table.sv eru_bmu_step.sv eru_bmu.sv eru_acs4.sv eru_trellis.sv eru_merge.sv eru_egress.sv eru_prbs31.sv eru_train_divide.sv eru_train.sv eru_track.sv eru_mon_counter.sv eru_mon.sv eru_reconf.sv eru_top.sv epoch_proof.sv
hierarchy -top epoch_proof
proc
flatten
# The ACS leaves are read as black boxes, so their outputs become free values
# here.
cutpoint -blackbox
cutpoint w:*u_table.g_bank*.entries_r
cutpoint w:u_top.u_egress.word_bits_r
chformal -remove c:u_top.*
opt_clean -purge
prep -top epoch_proof
# A register or operator whose output is only partly read keeps all of its
# inputs, which would bring back the samples, tracker estimates and trainer
# sums behind the tag and write enable bits. Cells are split by the bits that
# are read, and the rest is swept.
splitcells
opt_clean -purge
stat

[files]
rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_regs.sv
rtl/eru_ingress.sv
rtl/eru_window.sv
rtl/eru_table.sv
rtl/eru_bmu_step.sv
rtl/eru_bmu.sv
rtl/eru_acs4.sv
rtl/eru_trellis.sv
rtl/eru_merge.sv
rtl/eru_egress.sv
rtl/eru_prbs31.sv
rtl/eru_train_divide.sv
rtl/eru_train.sv
rtl/eru_track.sv
rtl/eru_mon_counter.sv
rtl/eru_mon.sv
rtl/eru_reconf.sv
rtl/eru_top.sv
dv/formal/epoch/epoch_proof.sv
