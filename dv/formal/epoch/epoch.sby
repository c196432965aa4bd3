[tasks]
prove
reach

# The proof is unbounded: k-induction closes at depth 4 with the helper
# invariants, and pdr beside it finds the deep counterexamples of a fault.
# The cover task reaches its last cover, a burst switch at the output, at
# step 42, well inside its depth.
[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 60

[engines]
prove: smtbmc yices
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DFORMAL -DERU_REDUCED --blackboxed-module eru_acs4 --blackboxed-module eru_profile --blackboxed-module eru_level_fit --top epoch_proof -f rtl/eru.f top_harness_pkg.sv top_harness.sv epoch_word_pkg.sv epoch_proof.sv
hierarchy -top epoch_proof
proc
flatten
# The ACS leaves, the profile store and the level fit are read as black
# boxes, so their outputs become free values here. Burst mode is free: the
# flag and announcement ports, BURST_CTRL and PROFILE_CMD are driven like
# every other input, and the switch, prefetch state, profile writes and fit
# writes reach the sequencer in any cycle. The one assumption left on them is
# that the profile store gives an allowed mode and L pair.
cutpoint -blackbox
cutpoint w:*u_table.g_bank*.entries_r
cutpoint w:u_harness.u_top.u_egress.word_bits_r
chformal -remove c:u_harness.u_top.*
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
rtl/eru.f
dv/formal/top_harness_pkg.sv
dv/formal/top_harness.sv
dv/formal/epoch/epoch_word_pkg.sv
dv/formal/epoch/epoch_proof.sv
