`verilator_config
// Coverage builds that hold the configuration bank leave the hardened cell
// out. Its 5,855 instances made the instrumented C++ of the top level grow
// from 163 MB to 221 MB, and tb_mt_dice_bit measures every line and branch of
// the cell.
coverage_off -file "*/rtl/mt_dice_bit.v"
