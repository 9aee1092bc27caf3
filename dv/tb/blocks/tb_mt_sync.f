rtl/mt_sync.v
+incdir+dv/checkers
dv/checkers/mt_sync_checker.sv
dv/tb/blocks/tb_mt_sync.sv
