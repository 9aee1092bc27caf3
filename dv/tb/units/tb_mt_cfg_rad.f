rtl/mt_dice_bit.v
rtl/mt_tmr_reg.v
rtl/mt_sync.v
rtl/mt_cfg_array.v
rtl/mt_cfg_copy.v
rtl/mt_cfg_regs.v
rtl/mt_cfg_active.v
rtl/mt_cfg_check.v
rtl/mt_commit_ctrl.v
rtl/mt_event_counters.v
rtl/mt_cfg_pattern.v
rtl/mt_cfg_windows.v
rtl/mt_cfg_test_regs.v
rtl/mt_i2c_target.v
rtl/mt_cfg_rad.v
+incdir+dv/checkers
dv/checkers/mt_i2c_target_checker.sv
dv/checkers/mt_commit_ctrl_checker.sv
dv/checkers/mt_cfg_regs_checker.sv
dv/checkers/mt_cfg_rad_checker.sv
dv/checkers/mt_formal_cfg_check_checker.sv
dv/checkers/mt_formal_event_counters_checker.sv
dv/tb/units/tb_mt_cfg_rad.sv
