rtl/mt_reciprocal.v
rtl/mt_normalizer.v
+incdir+dv/checkers
dv/checkers/mt_normalizer_checker.sv
dv/tb/units/tb_mt_normalizer.sv
