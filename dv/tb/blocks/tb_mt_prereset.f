rtl/mt_reset_sync.v
rtl/mt_tmr_reg.v
rtl/mt_dice_bit.v
+incdir+dv/checkers
dv/checkers/mt_reset_sync_checker.sv
dv/checkers/mt_formal_reset_sync_checker.sv
dv/checkers/mt_tmr_reg_checker.sv
dv/checkers/mt_formal_tmr_reg_checker.sv
dv/checkers/mt_dice_bit_checker.sv
dv/checkers/mt_formal_dice_bit_checker.sv
dv/tb/blocks/tb_mt_prereset.sv
