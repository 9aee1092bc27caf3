// Bound checker for mt_reset_sync: vote, settle window, mismatch, asynchronous assertion, release on the 2nd edge.
`include "mt_antecedent.svh"

module mt_reset_sync_checker (
    input logic       clk,
    input logic       rst_n_async,
    input logic       rst_n_sync,
    input logic       mismatch,
    input logic       chain_a,
    input logic       chain_b,
    input logic       chain_c,
    input logic [2:0] settle_first,
    input logic [2:0] settle_second
);

  logic vote;
  logic differ;
  logic settled;
  logic first_differ;
  logic second_differ;

  // Edges seen since time 0. Before the second one $past and $rose read the
  // random start state of the chains, not a released reset.
  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  // Before the first reset the chains can disagree in more than one flop, which
  // the single-upset checks do not allow for
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n_async) if (!rst_n_async) reset_seen <= 1'b1;

  // Edges since rst_n_async last fell, up to 2
  logic [1:0] high_edges;
  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) high_edges <= 2'd0;
    else if (high_edges < 2'd2) high_edges <= high_edges + 2'd1;
  end

  assign vote = (chain_a & chain_b) | (chain_a & chain_c) | (chain_b & chain_c);
  assign differ = (chain_a !== chain_b) || (chain_a !== chain_c);
  assign settled = (settle_second[0] & settle_second[1]) | (settle_second[0] & settle_second[2]) |
      (settle_second[1] & settle_second[2]);
  assign first_differ = (settle_first[0] !== settle_first[1]) || (settle_first[0] !== settle_first[2]);
  assign second_differ = (settle_second[0] !== settle_second[1]) ||
      (settle_second[0] !== settle_second[2]);

  a_out_is_majority :
  assert property (@(posedge clk) rst_n_sync === vote);

  // The settle vote follows the released reset by exactly two cycles
  `MT_ANTECEDENT(mt_reset_sync_checker, a_settle_delay, clk, !rst_n_async || !reset_seen,
                 high_edges == 2'd2)
  a_settle_delay :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) high_edges == 2'd2 |->
      settled == $past(
      rst_n_sync, 2
  ));

  // Chains are compared only once settled, the settle flops always
  `MT_ANTECEDENT(mt_reset_sync_checker, a_mismatch_means_differ, clk, !rst_n_async || !reset_seen,
                 mismatch)
  a_mismatch_means_differ :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) mismatch |->
      (differ && settled) || first_differ || second_differ);

  `MT_ANTECEDENT(mt_reset_sync_checker, a_differ_means_mismatch, clk, !rst_n_async || !reset_seen,
                 (differ && settled) || first_differ || second_differ)
  a_differ_means_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen)
      (differ && settled) || first_differ || second_differ |-> mismatch);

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

  // Single-upset model: a disagreement of the chains or of one settle stage is gone by the next edge.
  // A flipped first settle flop is passed on to its second one, which is then a disagreement of its own.
  `MT_ANTECEDENT(mt_reset_sync_checker, a_repair, clk, !rst_n_async || !reset_seen, differ)
  a_repair :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) differ |=> !differ);

  `MT_ANTECEDENT(mt_reset_sync_checker, a_settle_first_repair, clk, !rst_n_async || !reset_seen,
                 first_differ)
  a_settle_first_repair :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen)
      first_differ |=> !first_differ);

  `MT_ANTECEDENT(mt_reset_sync_checker, a_settle_second_repair, clk, !rst_n_async || !reset_seen,
                 second_differ)
  a_settle_second_repair :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen)
      second_differ |=> !second_differ);

endmodule

bind mt_reset_sync mt_reset_sync_checker u_mt_reset_sync_checker (
    .clk(clk),
    .rst_n_async(rst_n_async),
    .rst_n_sync(rst_n_sync),
    .mismatch(mismatch),
    .chain_a(chain_a_sync_reg),
    .chain_b(chain_b_sync_reg),
    .chain_c(chain_c_sync_reg),
    .settle_first({settle_c_first_reg, settle_b_first_reg, settle_a_first_reg}),
    .settle_second({settle_c_second_reg, settle_b_second_reg, settle_a_second_reg})
);
