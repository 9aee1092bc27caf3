// Payload buffer testbench at MAX_LINKS 4 and BUF_DEPTH 4
module tb_mt_payload_buffer_min;

  tb_mt_payload_buffer #(
      .MAX_LINKS(4),
      .BUF_DEPTH(4),
      .SEED     (2)
  ) bench ();

endmodule
