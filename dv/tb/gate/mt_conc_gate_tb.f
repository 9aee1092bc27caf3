// Top-level testbench around the synthesized netlist. The bound unit checkers
// name RTL signals that synthesis flattens away, so only the port checker stays.
+incdir+rtl/include
+define+MT_GATE_LEVEL
dv/tb/top/mt_tb_pkg.sv
dv/tb/mt_lock_rule_pkg.sv
+incdir+dv/checkers
dv/checkers/mt_conc_port_checker.sv
dv/tb/top/mt_link_source.sv
dv/tb/top/mt_i2c_ctrl.sv
dv/tb/blocks/tb_mt_ram_1r1w_regfile.sv
dv/tb/blocks/tb_mt_ram_1rw_fakeram.sv
dv/tb/gate/mt_conc_gate.sv
+incdir+dv/tb/top
dv/tb/top/mt_conc_tb.sv
