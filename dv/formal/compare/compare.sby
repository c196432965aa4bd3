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
read_slang -DFORMAL eru_pkg.sv eru_acs4.sv compare_harness.sv --top compare_harness
prep -top compare_harness

[files]
rtl/eru_pkg.sv
rtl/eru_acs4.sv
dv/formal/compare/compare_harness.sv
