// Byte-addressed block of shadow configuration, one mt_dice_bit per bit set in BIT_MASK
`include "mt_defs.vh"

module mt_cfg_array #(
    parameter BYTES = 1,
    parameter [BYTES*`MT_REGISTER_W-1:0] BIT_MASK = {BYTES * `MT_REGISTER_W{1'b1}},
    parameter [BYTES*`MT_REGISTER_W-1:0] RESET_VALUE = {BYTES * `MT_REGISTER_W{1'b0}}
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          write_en,
    input  wire [`MT_REGISTER_ADDR_W-`MT_REGISTER_W-1:0] write_index,
    input  wire [                    `MT_REGISTER_W-1:0] write_data,
    input  wire [`MT_REGISTER_ADDR_W-`MT_REGISTER_W-1:0] read_index,
    output reg  [                    `MT_REGISTER_W-1:0] read_data,
    output wire [              BYTES*`MT_REGISTER_W-1:0] q,
    output wire                                          mismatch
);

  localparam BYTE_W = `MT_REGISTER_W;
  localparam INDEX_W = `MT_REGISTER_ADDR_W - `MT_REGISTER_W;

  wire [BYTES*BYTE_W-1:0] bit_mismatch;

  genvar byte_i;
  genvar bit_i;
  generate
    for (byte_i = 0; byte_i < BYTES; byte_i = byte_i + 1) begin : g_byte
      if (BIT_MASK[BYTE_W*byte_i+:BYTE_W] != {BYTE_W{1'b0}}) begin : g_used
        localparam [INDEX_W-1:0] INDEX = byte_i;
        wire byte_we;

        assign byte_we = write_en & (write_index == INDEX);

        for (bit_i = 0; bit_i < BYTE_W; bit_i = bit_i + 1) begin : g_bit
          if (BIT_MASK[BYTE_W*byte_i+bit_i]) begin : g_cell
            mt_dice_bit #(
                .RESET_VALUE(RESET_VALUE[BYTE_W*byte_i+bit_i])
            ) u_bit (
                .clk     (clk),
                .rst_n   (rst_n),
                .we      (byte_we),
                .d       (write_data[bit_i]),
                .q       (q[BYTE_W*byte_i+bit_i]),
                .mismatch(bit_mismatch[BYTE_W*byte_i+bit_i])
            );
          end else begin : g_hole
            assign q[BYTE_W*byte_i+bit_i] = 1'b0;
            assign bit_mismatch[BYTE_W*byte_i+bit_i] = 1'b0;
          end
        end
      end else begin : g_gap
        assign q[BYTE_W*byte_i+:BYTE_W] = {BYTE_W{1'b0}};
        assign bit_mismatch[BYTE_W*byte_i+:BYTE_W] = {BYTE_W{1'b0}};
      end
    end
  endgenerate

  assign mismatch = |bit_mismatch;

  // Read mux
  integer read_i;
  always @* begin
    read_data = {BYTE_W{1'b0}};
    for (read_i = 0; read_i < BYTES; read_i = read_i + 1) begin
      read_data = read_data | (q[BYTE_W*read_i+:BYTE_W] & {BYTE_W{read_index == read_i[INDEX_W-1:0]}});
    end
  end

endmodule
