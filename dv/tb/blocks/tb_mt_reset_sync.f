rtl/mt_reset_sync.v
+incdir+dv/checkers
dv/checkers/mt_reset_sync_checker.sv
dv/checkers/mt_formal_reset_sync_checker.sv
dv/tb/blocks/tb_mt_reset_sync.sv
