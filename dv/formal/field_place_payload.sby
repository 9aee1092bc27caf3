[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . mt_field_place.v field_place_harness.sv --top field_place_harness -G VALUE_W=128
prep -top field_place_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_field_place.v rtl/mt_field_place.v
field_place_harness.sv dv/formal/field_place_harness.sv
