rtl/mt_tmr_reg.v
rtl/mt_ram_1rw.v
rtl/mt_snapshot.v
+incdir+dv/checkers
dv/checkers/mt_snapshot_checker.sv
dv/tb/units/tb_mt_snapshot.sv
