[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . mt_tmr_reg.v mt_time_base.v time_base_harness.sv --top time_base_harness
prep -top time_base_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_time_base.v rtl/mt_time_base.v
time_base_harness.sv dv/formal/time_base_harness.sv
