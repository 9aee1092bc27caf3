[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . mt_tmr_reg.v mt_ram_1rw.v mt_pattern_gen.v prediction_check_harness.sv --top prediction_check_harness
# The memory's rows become free values, so its words and parity bits take every value and only the
# prediction logic is proved
cutpoint w:u_gen.rd_data
prep -top prediction_check_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_ram_1rw.v rtl/mt_ram_1rw.v
mt_pattern_gen.v rtl/mt_pattern_gen.v
prediction_check_harness.sv dv/formal/prediction_check_harness.sv
