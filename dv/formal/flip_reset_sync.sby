[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang mt_reset_sync.v mt_reset_sync_flip.v flip_reset_sync_harness.sv --top flip_reset_sync_harness
prep -top flip_reset_sync_harness

[files]
mt_reset_sync.v rtl/mt_reset_sync.v
mt_reset_sync_flip.v gen/mt_reset_sync_flip.v
flip_reset_sync_harness.sv dv/formal/flip_reset_sync_harness.sv
