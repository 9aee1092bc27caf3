// The configuration unit testbench with every mode code below MT_MODES let through the mode check
module tb_mt_cfg_rad_modes;

  tb_mt_cfg_rad tb ();

endmodule
