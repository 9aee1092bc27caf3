// A flip of one copy of mt_dice_bit never reaches q, checked against a fault-free register
`include "mt_antecedent.svh"

module mt_formal_dice_bit_checker #(
    parameter logic RESET_VALUE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic we,
    input logic d,
    input logic q
);

  logic clean_q;

  // Both the cell and its twin start from random values, so the comparison
  // starts after the first reset
  logic reset_seen = 1'b0;
  logic out_of_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_q <= RESET_VALUE;
      reset_seen <= 1'b1;
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= reset_seen;
      if (we) begin
        clean_q <= d;
      end
    end
  end

  `MT_ANTECEDENT(mt_formal_dice_bit_checker, a_flip_never_reaches_q, clk, !rst_n, out_of_reset)
  a_flip_never_reaches_q :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> q == clean_q)
  else
    $error("voted output %b differs from the fault-free value %b", $sampled(q), $sampled(clean_q));

endmodule

bind mt_dice_bit mt_formal_dice_bit_checker #(
    .RESET_VALUE(RESET_VALUE)
) u_mt_formal_dice_bit_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (we),
    .d    (d),
    .q    (q)
);
