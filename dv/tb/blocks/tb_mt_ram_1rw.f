+incdir+dv/checkers
rtl/mt_ram_1rw.v
rtl/mt_ram_1rw_macro.v
dv/checkers/mt_ram_1rw_checker.sv
dv/tb/blocks/tb_mt_ram_1rw_fakeram.sv
dv/tb/blocks/tb_mt_ram_1rw.sv
