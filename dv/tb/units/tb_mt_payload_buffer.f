rtl/mt_tmr_reg.v
rtl/mt_ram_1r1w.v
rtl/mt_record_bounds.v
rtl/mt_record_cut.v
rtl/mt_population_count.v
rtl/mt_record_check.v
rtl/mt_payload_buffer.v
+incdir+dv/checkers
dv/checkers/mt_tmr_reg_checker.sv
dv/checkers/mt_ram_1r1w_checker.sv
dv/checkers/mt_payload_buffer_checker.sv
dv/checkers/mt_formal_payload_buffer_checker.sv
dv/tb/units/tb_mt_payload_buffer.sv
