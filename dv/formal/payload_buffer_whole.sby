[options]
mode prove
depth 64

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mt_tmr_reg.v mt_ram_1r1w.v mt_record_bounds.v mt_record_cut.v mt_population_count.v mt_record_check.v mt_payload_buffer.v payload_buffer_harness.sv --top payload_buffer_harness -G WHOLE_ONLY=1
prep -top payload_buffer_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_ram_1r1w.v rtl/mt_ram_1r1w.v
mt_record_bounds.v rtl/mt_record_bounds.v
mt_record_cut.v rtl/mt_record_cut.v
mt_population_count.v rtl/mt_population_count.v
mt_record_check.v rtl/mt_record_check.v
mt_payload_buffer.v rtl/mt_payload_buffer.v
payload_buffer_harness.sv dv/formal/payload_buffer_harness.sv
