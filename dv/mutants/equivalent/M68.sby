[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mt_tmr_reg.v gold.v gate.v M68_miter.sv --top m68_miter
prep -top m68_miter

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
gold.v gold/mt_link_lock.v
gate.v gate/mt_link_lock.v
M68_miter.sv M68_miter.sv
