[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang mt_tmr_reg.v mt_tmr_reg_flip.v flip_tmr_harness.sv --top flip_tmr_harness
prep -top flip_tmr_harness

[files]
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_tmr_reg_flip.v gen/mt_tmr_reg_flip.v
flip_tmr_harness.sv dv/formal/flip_tmr_harness.sv
