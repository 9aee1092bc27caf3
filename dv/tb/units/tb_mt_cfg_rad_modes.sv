// The configuration unit testbench in a build whose mode mask leaves out the automatic modes
module tb_mt_cfg_rad_modes;

  tb_mt_cfg_rad tb ();

endmodule
