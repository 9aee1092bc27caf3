+incdir+rtl/include
rtl/mt_tmr_reg.v
rtl/mt_event_counters.v
+incdir+dv/checkers
dv/checkers/mt_tmr_reg_checker.sv
dv/checkers/mt_formal_tmr_reg_checker.sv
dv/checkers/mt_formal_event_counters_checker.sv
dv/tb/blocks/tb_mt_event_counters.sv
