[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . mt_dice_bit.v mt_tmr_reg.v mt_sync.v mt_i2c_target.v mt_cfg_array.v mt_cfg_copy.v mt_cfg_regs.v mt_cfg_active.v mt_cfg_check.v mt_commit_ctrl.v mt_event_counters.v mt_cfg_pattern.v mt_cfg_windows.v mt_cfg_test_regs.v mt_cfg_rad.v report_stages_harness.sv --top report_stages_harness -G FLIP=0
# The sub-units' mismatch ORs become free inputs, and the sub-units, left driving nothing that is
# checked, are dropped. The unit's own voted registers keep their copies apart.
cutpoint w:u_rad.shadow_mismatch w:u_rad.active_mismatch w:u_rad.i2c_upset w:u_rad.regs_upset w:u_rad.capture_upset w:u_rad.check_upset w:u_rad.commit_upset w:u_rad.counters_upset w:u_rad.frame_counters_upset w:u_rad.pattern_mismatch w:u_rad.snapshot_settings_mismatch w:u_rad.pattern_copy_upset w:u_rad.windows_upset w:u_rad.test_regs_upset
setattr -unset keep w:u_rad.u_i2c.* w:u_rad.u_regs.* w:u_rad.u_check.* w:u_rad.u_commit.* w:u_rad.u_active.* w:u_rad.u_counters.* w:u_rad.u_frame_counters.* w:u_rad.u_pattern.* w:u_rad.u_windows.* w:u_rad.u_test_regs.*
opt_clean
prep -top report_stages_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_dice_bit.v rtl/mt_dice_bit.v
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_sync.v rtl/mt_sync.v
mt_i2c_target.v rtl/mt_i2c_target.v
mt_cfg_array.v rtl/mt_cfg_array.v
mt_cfg_copy.v rtl/mt_cfg_copy.v
mt_cfg_regs.v rtl/mt_cfg_regs.v
mt_cfg_active.v rtl/mt_cfg_active.v
mt_cfg_check.v rtl/mt_cfg_check.v
mt_commit_ctrl.v rtl/mt_commit_ctrl.v
mt_event_counters.v rtl/mt_event_counters.v
mt_cfg_pattern.v rtl/mt_cfg_pattern.v
mt_cfg_windows.v rtl/mt_cfg_windows.v
mt_cfg_test_regs.v rtl/mt_cfg_test_regs.v
mt_cfg_rad.v rtl/mt_cfg_rad.v
report_stages_harness.sv dv/formal/report_stages_harness.sv
