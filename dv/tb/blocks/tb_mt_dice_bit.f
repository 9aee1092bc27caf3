rtl/mt_dice_bit.v
+incdir+dv/checkers
dv/checkers/mt_dice_bit_checker.sv
dv/checkers/mt_formal_dice_bit_checker.sv
dv/tb/blocks/tb_mt_dice_bit.sv
