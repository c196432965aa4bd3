[tasks]
prove
narrow

[options]
prove: mode prove
prove: depth 4
narrow: mode cover
narrow: depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -f rtl/eru.f compare_harness.sv --top compare_harness
prep -top compare_harness

[files]
rtl/eru.f
dv/formal/compare/compare_harness.sv
