// Payload buffer testbench at MAX_LINKS 14 and BUF_DEPTH 16
module tb_mt_payload_buffer_max;

  tb_mt_payload_buffer #(
      .MAX_LINKS(14),
      .BUF_DEPTH(16),
      .SEED     (3)
  ) bench ();

endmodule
