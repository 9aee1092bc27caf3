rtl/mt_tmr_reg.v
rtl/mt_ram_1rw.v
rtl/mt_pattern_gen.v
rtl/mt_link_lock.v
rtl/mt_link_aligner.v
+incdir+dv/checkers
dv/checkers/mt_ram_1rw_checker.sv
dv/checkers/mt_link_aligner_checker.sv
dv/checkers/mt_pattern_gen_checker.sv
dv/tb/mt_lock_rule_pkg.sv
dv/tb/units/tb_mt_pattern_gen.sv
