[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mt_tmr_reg.v mt_energy_code.v mt_field_place.v mt_field_cover.v mt_crc_tree.v mt_packer.v report_contain_harness.sv --top report_contain_harness
prep -top report_contain_harness
flatten
opt -share_all

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_energy_code.v rtl/mt_energy_code.v
mt_field_place.v rtl/mt_field_place.v
mt_field_cover.v rtl/mt_field_cover.v
mt_crc_tree.v rtl/mt_crc_tree.v
mt_packer.v rtl/mt_packer.v
report_contain_harness.sv dv/formal/report_contain_harness.sv
