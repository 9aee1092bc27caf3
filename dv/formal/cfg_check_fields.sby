[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mt_tmr_reg.v mt_cfg_check.v cfg_check_harness.sv --top cfg_check_harness
prep -top cfg_check_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_cfg_check.v rtl/mt_cfg_check.v
cfg_check_harness.sv dv/formal/cfg_check_harness.sv
