rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_acs4.sv
rtl/eru_trellis.sv
rtl/eru_merge.sv
dv/unit/tb_util_pkg.sv
dv/unit/trellis/trellis_model_pkg.sv
dv/unit/trellis/tb_trellis.sv
dv/formal/epoch/epoch_word_pkg.sv
dv/formal/epoch/epoch_trellis_check.sv
dv/formal/epoch/epoch_merge_check.sv
