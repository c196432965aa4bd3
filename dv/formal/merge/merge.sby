[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL eru_pkg.sv eru_merge.sv merge_harness.sv --top merge_harness
prep -top merge_harness

[files]
rtl/eru_pkg.sv
rtl/eru_merge.sv
dv/formal/merge/merge_harness.sv
