rtl/mt_threshold_sel.v
+incdir+dv/checkers
dv/checkers/mt_threshold_sel_checker.sv
dv/tb/units/tb_mt_threshold_sel.sv
