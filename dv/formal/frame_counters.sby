[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . mt_tmr_reg.v mt_event_counters.v frame_counters_harness.sv --top frame_counters_harness
prep -top frame_counters_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_event_counters.v rtl/mt_event_counters.v
frame_counters_harness.sv dv/formal/frame_counters_harness.sv
