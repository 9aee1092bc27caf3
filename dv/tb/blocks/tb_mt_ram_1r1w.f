+incdir+dv/checkers
rtl/mt_ram_1r1w.v
rtl/mt_ram_macro.v
dv/checkers/mt_ram_1r1w_checker.sv
dv/tb/blocks/tb_mt_ram_1r1w_regfile.sv
dv/tb/blocks/tb_mt_ram_1r1w.sv
