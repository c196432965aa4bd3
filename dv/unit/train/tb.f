rtl/eru_pkg.sv
rtl/eru_prbs31.sv
rtl/eru_train_divide.sv
rtl/eru_train_lock.sv
rtl/eru_train_result.sv
rtl/eru_train.sv
dv/unit/tb_util_pkg.sv
dv/unit/train/train_model_pkg.sv
dv/unit/train/train_stimulus_pkg.sv
dv/unit/train/tb_train.sv
