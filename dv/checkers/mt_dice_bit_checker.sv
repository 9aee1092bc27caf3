// Bound checker for mt_dice_bit: vote, mismatch, write and single-upset repair.
`include "mt_antecedent.svh"

module mt_dice_bit_checker #(
    parameter bit RESET_VALUE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic we,
    input logic d,
    input logic q,
    input logic mismatch,
    input logic copy_a,
    input logic copy_b,
    input logic copy_c
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic vote;
  logic differ;

  assign vote   = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  assign differ = (copy_a !== copy_b) || (copy_a !== copy_c);

  a_q_is_majority :
  assert property (@(posedge clk) q === vote);

  `MT_ANTECEDENT(mt_dice_bit_checker, a_mismatch_means_differ, clk, !rst_n || !reset_seen, mismatch)
  a_mismatch_means_differ :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mismatch |-> differ);

  `MT_ANTECEDENT(mt_dice_bit_checker, a_differ_means_mismatch, clk, !rst_n || !reset_seen, differ)
  a_differ_means_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) differ |-> mismatch);

  `MT_ANTECEDENT(mt_dice_bit_checker, a_reset_value, clk, 1'b0, !rst_n)
  a_reset_value :
  assert property (@(posedge clk) !rst_n |=> (q == RESET_VALUE) && !mismatch);

  // The reset wins at the edge that releases it, where disable iff already sees
  // rst_n high, so the load also needs rst_n sampled high.
  `MT_ANTECEDENT(mt_dice_bit_checker, a_write, clk, !rst_n || !reset_seen, rst_n && we)
  a_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && we |=> q == $past(
      d
  ));

  // Single-upset model: a disagreement is repaired by the next edge and never moves q.
  `MT_ANTECEDENT(mt_dice_bit_checker, a_repair, clk, !rst_n || !reset_seen, mismatch)
  a_repair :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mismatch |=> !mismatch);

  `MT_ANTECEDENT(mt_dice_bit_checker, a_hold, clk, !rst_n || !reset_seen, $past(rst_n) && !we)
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && !we |=> q == $past(
      q
  ));

endmodule

// Builds with thousands of cells define MT_DICE_CHECK_SAMPLE and bind a
// sample of them on their own.
`ifndef MT_DICE_CHECK_SAMPLE
bind mt_dice_bit mt_dice_bit_checker #(
    .RESET_VALUE(RESET_VALUE)
) u_mt_dice_bit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .we(we),
    .d(d),
    .q(q),
    .mismatch(mismatch),
    .copy_a(copy_a_reg),
    .copy_b(copy_b_reg),
    .copy_c(copy_c_reg)
);
`endif
