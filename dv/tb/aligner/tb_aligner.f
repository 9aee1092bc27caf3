rtl/mt_tmr_reg.v
rtl/mt_link_lock.v
rtl/mt_link_aligner.v
+incdir+dv/checkers
dv/checkers/mt_link_aligner_checker.sv
dv/tb/mt_lock_rule_pkg.sv
dv/tb/aligner/tb_aligner.sv
