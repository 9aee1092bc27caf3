rtl/mt_csa_tree.v
rtl/mt_digit_sum.v
rtl/mt_booth_recode.v
rtl/mt_dense_quant.v
+incdir+dv/checkers
dv/checkers/mt_dense_quant_checker.sv
dv/tb/units/tb_mt_dense_quant.sv
