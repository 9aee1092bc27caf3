[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . mt_tmr_reg.v mt_ram_1rw.v mt_snapshot.v snapshot_stop_harness.sv --top snapshot_stop_harness
prep -top snapshot_stop_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_ram_1rw.v rtl/mt_ram_1rw.v
mt_snapshot.v rtl/mt_snapshot.v
snapshot_stop_harness.sv dv/formal/snapshot_stop_harness.sv
