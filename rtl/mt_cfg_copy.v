// One group of active configuration, a row of mt_dice_bit cells that all load the shadow in one cycle.
module mt_cfg_copy #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q,
    output wire             mismatch
);

  wire [WIDTH-1:0] bit_mismatch;

  genvar bit_i;
  generate
    for (bit_i = 0; bit_i < WIDTH; bit_i = bit_i + 1) begin : g_bit
      mt_dice_bit #(
          .RESET_VALUE(RESET_VALUE[bit_i])
      ) u_bit (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (load),
          .d       (d[bit_i]),
          .q       (q[bit_i]),
          .mismatch(bit_mismatch[bit_i])
      );
    end
  endgenerate

  assign mismatch = |bit_mismatch;

endmodule
