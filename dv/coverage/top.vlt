`verilator_config
// Top-level coverage builds leave the hardened configuration cell out. Its
// 5,855 instances made the instrumented C++ several times larger than the
// block itself, and tb_mt_dice_bit measures every line and branch of it.
coverage_off -file "*/rtl/mt_dice_bit.v"
