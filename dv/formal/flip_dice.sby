[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang mt_dice_bit.v mt_dice_bit_flip.v flip_dice_harness.sv --top flip_dice_harness
prep -top flip_dice_harness

[files]
mt_dice_bit.v rtl/mt_dice_bit.v
mt_dice_bit_flip.v gen/mt_dice_bit_flip.v
flip_dice_harness.sv dv/formal/flip_dice_harness.sv
