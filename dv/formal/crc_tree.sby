[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mt_crc_tree.v crc_tree_harness.sv --top crc_tree_harness
prep -top crc_tree_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_crc_tree.v rtl/mt_crc_tree.v
crc_tree_harness.sv dv/formal/crc_tree_harness.sv
