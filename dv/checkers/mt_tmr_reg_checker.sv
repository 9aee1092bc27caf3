// Bound checker for mt_tmr_reg: bitwise vote, mismatch, load and single-upset repair.
`include "mt_antecedent.svh"

module mt_tmr_reg_checker #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             en,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q,
    input logic             mismatch,
    input logic [WIDTH-1:0] copy_a,
    input logic [WIDTH-1:0] copy_b,
    input logic [WIDTH-1:0] copy_c
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [WIDTH-1:0] vote;
  logic             differ;

  assign vote   = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  assign differ = (copy_a !== copy_b) || (copy_a !== copy_c);

  a_q_is_majority :
  assert property (@(posedge clk) q === vote);

  `MT_ANTECEDENT(mt_tmr_reg_checker, a_mismatch_means_differ, clk, !rst_n || !reset_seen, mismatch)
  a_mismatch_means_differ :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mismatch |-> differ);

  `MT_ANTECEDENT(mt_tmr_reg_checker, a_differ_means_mismatch, clk, !rst_n || !reset_seen, differ)
  a_differ_means_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) differ |-> mismatch);

  `MT_ANTECEDENT(mt_tmr_reg_checker, a_reset_value, clk, 1'b0, !rst_n)
  a_reset_value :
  assert property (@(posedge clk) !rst_n |=> (q == RESET_VALUE) && !mismatch);

  // The reset wins at the edge that releases it, where disable iff already sees
  // rst_n high, so the load also needs rst_n sampled high.
  `MT_ANTECEDENT(mt_tmr_reg_checker, a_load, clk, !rst_n || !reset_seen, rst_n && en)
  a_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && en |=> q == $past(
      d
  ));

  // Single-upset model: a disagreement is repaired by the next edge and never moves q.
  `MT_ANTECEDENT(mt_tmr_reg_checker, a_repair, clk, !rst_n || !reset_seen, mismatch)
  a_repair :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mismatch |=> !mismatch);

  `MT_ANTECEDENT(mt_tmr_reg_checker, a_hold, clk, !rst_n || !reset_seen, $past(rst_n) && !en)
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && !en |=> q == $past(
      q
  ));

endmodule

bind mt_tmr_reg mt_tmr_reg_checker #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_mt_tmr_reg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .d(d),
    .q(q),
    .mismatch(mismatch),
    .copy_a(copy_a_reg),
    .copy_b(copy_b_reg),
    .copy_c(copy_c_reg)
);
