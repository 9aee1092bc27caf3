// The CRC trees give the bitwise CRC of every message with at most one bit set, at every OUT_LINKS
`include "mt_defs.vh"

module crc_tree_harness #(
    parameter int MAX_LINKS = 14
) (
    input logic                        clk,
    input logic [MAX_LINKS*`MT_LINK_W-1:0] frame,
    input logic [     `MT_OUT_LINKS_W-1:0] out_links
);

  localparam int FRAME_W = MAX_LINKS * `MT_LINK_W;

  // Links from OUT_LINKS up are cleared before the trees, as the packer does
  logic [FRAME_W-1:0] message;
  logic [       15:0] remainder;

  assign message = frame & ~({FRAME_W{1'b1}} << (11'd32 * 11'(out_links)));

  mt_crc_tree #(
      .MAX_LINKS(MAX_LINKS)
  ) u_tree (
      .frame    (message),
      .out_links(out_links),
      .remainder(remainder)
  );

  // CRC-16 from frame bit 32 OUT_LINKS - 1 down to 0: polynomial 0x1021, initial value 0xFFFF
  logic [15:0] serial_crc;
  logic        feedback;

  always @(*) begin
    serial_crc = 16'hFFFF;
    for (int frame_bit = FRAME_W - 1; frame_bit >= 0; frame_bit--) begin
      if (frame_bit < 32 * int'(out_links)) begin
        feedback = serial_crc[15] ^ message[frame_bit];
        serial_crc = {serial_crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
  end

  // Both sides are affine in the message bits, the trees being XORs of fixed taps and a constant
  // of OUT_LINKS, so agreement on no bit and on every single bit means agreement on every message.
  always @(*) begin
    assume ((message & (message - 1'b1)) == '0);
    if (out_links >= 1 && int'(out_links) <= MAX_LINKS) begin
      assert (remainder == serial_crc);
    end
  end

endmodule
