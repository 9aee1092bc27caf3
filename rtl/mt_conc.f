+incdir+rtl/include
rtl/mt_dice_bit.v
rtl/mt_tmr_reg.v
rtl/mt_sync.v
rtl/mt_reset_sync.v
rtl/mt_ram_1r1w.v
rtl/mt_time_base.v
rtl/mt_link_lock.v
rtl/mt_link_aligner.v
rtl/mt_unpack_calib.v
rtl/mt_reciprocal.v
rtl/mt_normalizer.v
rtl/mt_digit_sum.v
rtl/mt_booth_recode.v
rtl/mt_conv_engine.v
rtl/mt_dense_quant.v
rtl/mt_energy_code.v
rtl/mt_best_choice.v
rtl/mt_stc_repeater.v
rtl/mt_threshold_sel.v
rtl/mt_record_bounds.v
rtl/mt_record_cut.v
rtl/mt_population_count.v
rtl/mt_record_check.v
rtl/mt_payload_buffer.v
rtl/mt_field_place.v
rtl/mt_field_cover.v
rtl/mt_crc_tree.v
rtl/mt_packer.v
rtl/mt_i2c_target.v
rtl/mt_cfg_array.v
rtl/mt_cfg_copy.v
rtl/mt_cfg_regs.v
rtl/mt_cfg_active.v
rtl/mt_cfg_check.v
rtl/mt_commit_ctrl.v
rtl/mt_event_counters.v
rtl/mt_csa_tree.v
rtl/mt_cfg_rad.v
rtl/mt_conc.v
