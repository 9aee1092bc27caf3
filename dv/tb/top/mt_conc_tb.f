+incdir+rtl/include
+define+MT_DICE_CHECK_SAMPLE
dv/tb/top/mt_tb_pkg.sv
dv/tb/mt_lock_rule_pkg.sv
+incdir+dv/checkers
dv/checkers/mt_conc_port_checker.sv
dv/checkers/mt_formal_strobe_checker.sv
dv/checkers/mt_formal_strobe_port_checker.sv
dv/checkers/mt_time_base_checker.sv
dv/checkers/mt_link_aligner_checker.sv
dv/checkers/mt_pattern_gen_checker.sv
dv/checkers/mt_unpack_calib_checker.sv
dv/checkers/mt_normalizer_checker.sv
dv/checkers/mt_conv_engine_checker.sv
dv/checkers/mt_dense_quant_checker.sv
dv/checkers/mt_packer_checker.sv
dv/checkers/mt_threshold_sel_checker.sv
dv/checkers/mt_payload_buffer_checker.sv
dv/checkers/mt_best_choice_checker.sv
dv/checkers/mt_stc_repeater_checker.sv
dv/checkers/mt_i2c_target_checker.sv
dv/checkers/mt_cfg_regs_checker.sv
dv/checkers/mt_commit_ctrl_checker.sv
dv/checkers/mt_cfg_rad_checker.sv
dv/checkers/mt_dice_bit_checker.sv
dv/checkers/mt_tmr_reg_checker.sv
dv/checkers/mt_sync_checker.sv
dv/checkers/mt_reset_sync_checker.sv
dv/checkers/mt_ram_1r1w_checker.sv
dv/tb/top/mt_conc_binds.sv
dv/tb/top/mt_link_source.sv
dv/tb/top/mt_i2c_ctrl.sv
dv/tb/top/mt_conc_cover.sv
+incdir+dv/tb/top
dv/tb/top/mt_conc_tb.sv
