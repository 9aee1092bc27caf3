+incdir+rtl/include
dv/tb/top/mt_tb_pkg.sv
dv/checkers/mt_conc_port_checker.sv
dv/tb/top/mt_link_source.sv
dv/tb/top/mt_i2c_ctrl.sv
+incdir+dv/tb/top
dv/tb/top/mt_conc_tb.sv
