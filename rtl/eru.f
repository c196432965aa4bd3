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
rtl/eru_train_lock.sv
rtl/eru_train_result.sv
rtl/eru_train.sv
rtl/eru_track.sv
rtl/eru_mon_counter.sv
rtl/eru_mon.sv
rtl/eru_ram_model.sv
rtl/eru_ram.sv
rtl/eru_reconf_transform.sv
rtl/eru_profile.sv
rtl/eru_level_fit.sv
rtl/eru_reconf_burst.sv
rtl/eru_reconf.sv
rtl/eru_top.sv
