rtl/mt_tmr_reg.v
rtl/mt_time_base.v
+incdir+dv/checkers
dv/checkers/mt_time_base_checker.sv
dv/checkers/mt_formal_time_base_checker.sv
dv/tb/units/tb_mt_time_base.sv
