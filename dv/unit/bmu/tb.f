rtl/eru_pkg.sv
rtl/eru_clock_gate.sv
rtl/eru_table.sv
rtl/eru_bmu_step.sv
rtl/eru_bmu.sv
dv/unit/tb_util_pkg.sv
dv/unit/bmu/tb_bmu.sv
dv/formal/epoch/epoch_word_pkg.sv
dv/formal/epoch/epoch_step_check.sv
