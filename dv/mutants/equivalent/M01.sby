[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mt_tmr_reg.v gold.v gate.v M01_miter.sv --top m01_miter
prep -top m01_miter

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
gold.v gold/mt_time_base.v
gate.v gate/mt_time_base.v
M01_miter.sv M01_miter.sv
