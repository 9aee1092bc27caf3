`verilator_config
// Keep the mismatch vectors of the configuration bank as variables. Without
// this, Verilator folds the copy compares of all 5,855 hardened cells into a
// few single expressions of several MB, which took clang++ over 25 minutes.
public_flat_rd -module "mt_cfg_array" -var "bit_mismatch"
public_flat_rd -module "mt_cfg_copy" -var "bit_mismatch"
