// Netlist testbench with the unknown-value checker on the outputs
-f dv/tb/gate/mt_conc_gate_tb.f
dv/tb/gate/mt_conc_x_checker.sv
