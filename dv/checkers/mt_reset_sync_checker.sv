// Bound checker for mt_reset_sync: vote, mismatch, asynchronous assertion, release on the 2nd edge.
`include "mt_antecedent.svh"

module mt_reset_sync_checker (
    input logic clk,
    input logic rst_n_async,
    input logic rst_n_sync,
    input logic mismatch,
    input logic chain_a,
    input logic chain_b,
    input logic chain_c
);

  logic vote;
  logic differ;

  // Edges seen since time 0. Before the second one $past and $rose read the
  // random start state of the chains, not a released reset.
  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  // Before the first reset the chains can disagree in more than one flop, which
  // the single-upset checks do not allow for
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n_async) if (!rst_n_async) reset_seen <= 1'b1;

  assign vote   = (chain_a & chain_b) | (chain_a & chain_c) | (chain_b & chain_c);
  assign differ = (chain_a !== chain_b) || (chain_a !== chain_c);

  a_out_is_majority :
  assert property (@(posedge clk) rst_n_sync === vote);

  `MT_ANTECEDENT(mt_reset_sync_checker, a_mismatch_means_differ, clk, !rst_n_async || !reset_seen,
                 mismatch)
  a_mismatch_means_differ :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) mismatch |-> differ);

  `MT_ANTECEDENT(mt_reset_sync_checker, a_differ_means_mismatch, clk, !rst_n_async || !reset_seen,
                 differ)
  a_differ_means_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) differ |-> mismatch);

  `MT_ANTECEDENT(mt_reset_sync_checker, a_async_assert, clk, 1'b0, !rst_n_async)
  a_async_assert :
  assert property (@(posedge clk) !rst_n_async |-> !rst_n_sync && !mismatch);

  // Released only after two edges sampled rst_n_async high, and always by the edge after those two.
  `MT_ANTECEDENT(mt_reset_sync_checker, a_release_not_early, clk, 1'b0, edges == 2 && $rose
                 (rst_n_sync))
  a_release_not_early :
  assert property (@(posedge clk) edges == 2 && $rose(
      rst_n_sync
  ) |-> $past(
      rst_n_async, 1
  ) && $past(
      rst_n_async, 2
  ));

  `MT_ANTECEDENT(mt_reset_sync_checker, a_release_not_late, clk, 1'b0, edges == 2 && $past
                 (rst_n_async, 1) && $past(rst_n_async, 2) && rst_n_async)
  a_release_not_late :
  assert property (@(posedge clk) edges == 2 && $past(
      rst_n_async, 1
  ) && $past(
      rst_n_async, 2
  ) && rst_n_async |-> rst_n_sync);

  // Single-upset model: a disagreement is repaired by the next edge.
  `MT_ANTECEDENT(mt_reset_sync_checker, a_repair, clk, !rst_n_async || !reset_seen, mismatch)
  a_repair :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) mismatch |=> !mismatch);

endmodule

bind mt_reset_sync mt_reset_sync_checker u_mt_reset_sync_checker (
    .clk(clk),
    .rst_n_async(rst_n_async),
    .rst_n_sync(rst_n_sync),
    .mismatch(mismatch),
    .chain_a(chain_a_sync_reg),
    .chain_b(chain_b_sync_reg),
    .chain_c(chain_c_sync_reg)
);
