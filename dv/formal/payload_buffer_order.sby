[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -I . mt_tmr_reg.v mt_ram_1r1w.v mt_record_bounds.v mt_record_cut.v mt_population_count.v mt_record_check.v mt_payload_buffer.v payload_buffer_order_harness.sv --top payload_buffer_order_harness
prep -top payload_buffer_order_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_ram_1r1w.v rtl/mt_ram_1r1w.v
mt_record_bounds.v rtl/mt_record_bounds.v
mt_record_cut.v rtl/mt_record_cut.v
mt_population_count.v rtl/mt_population_count.v
mt_record_check.v rtl/mt_record_check.v
mt_payload_buffer.v rtl/mt_payload_buffer.v
payload_buffer_order_harness.sv dv/formal/payload_buffer_order_harness.sv
