rtl/mt_csa_tree.v
rtl/mt_digit_sum.v
rtl/mt_booth_recode.v
rtl/mt_conv_engine.v
+incdir+dv/checkers
dv/checkers/mt_conv_engine_checker.sv
dv/tb/units/tb_mt_conv_engine.sv
