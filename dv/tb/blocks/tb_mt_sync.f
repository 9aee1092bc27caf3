rtl/mt_sync.v
dv/checkers/mt_sync_checker.sv
dv/tb/blocks/tb_mt_sync.sv
