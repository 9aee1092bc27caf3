-f dv/tb/top/mt_conc_tb.f
dv/tb/upset/mt_upset_tb.sv
