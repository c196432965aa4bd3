[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -f rtl/eru.f merge_harness.sv --top merge_harness
prep -top merge_harness

[files]
rtl/eru.f
dv/formal/merge/merge_harness.sv
