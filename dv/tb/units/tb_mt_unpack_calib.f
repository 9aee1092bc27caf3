rtl/mt_unpack_calib.v
+incdir+dv/checkers
dv/checkers/mt_unpack_calib_checker.sv
dv/tb/units/tb_mt_unpack_calib.sv
