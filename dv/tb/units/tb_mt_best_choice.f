rtl/mt_tmr_reg.v
rtl/mt_csa_tree.v
rtl/mt_energy_code.v
rtl/mt_best_choice.v
rtl/mt_stc_repeater.v
rtl/mt_field_place.v
rtl/mt_field_cover.v
rtl/mt_crc_tree.v
rtl/mt_packer.v
+incdir+dv/checkers
dv/checkers/mt_best_choice_checker.sv
dv/checkers/mt_stc_repeater_checker.sv
dv/checkers/mt_packer_checker.sv
dv/tb/units/tb_mt_best_choice.sv
