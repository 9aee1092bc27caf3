// mt_reset_sync against a fault-free chain and settle stage: a flip of one flop never reaches
// rst_n_sync, is hidden in the settle window and is reported after it
`include "mt_antecedent.svh"

module mt_formal_reset_sync_checker (
    input logic       clk,
    input logic       rst_n_async,
    input logic       rst_n_sync,
    input logic       mismatch,
    input logic [2:0] chain_meta,
    input logic [2:0] chain_sync,
    input logic [2:0] settle_first,
    input logic [2:0] settle_second
);

  logic clean_meta;
  logic clean_sync;
  logic clean_first;
  logic clean_second;
  logic flipped;

  // Both chains start from random values, so the comparison waits for the first reset
  logic reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      clean_meta   <= 1'b0;
      clean_sync   <= 1'b0;
      clean_first  <= 1'b0;
      clean_second <= 1'b0;
    end else begin
      clean_meta   <= 1'b1;
      clean_sync   <= clean_meta;
      clean_first  <= clean_sync;
      clean_second <= clean_first;
    end
  end

  // Any flop away from its fault-free value. A chain that samples the release an edge late counts too.
  assign flipped = ({chain_meta, chain_sync} != {{3{clean_meta}}, {3{clean_sync}}}) ||
      ({settle_first, settle_second} != {{3{clean_first}}, {3{clean_second}}});

  `MT_ANTECEDENT(mt_formal_reset_sync_checker, a_flip_never_reaches_reset, clk, 1'b0, reset_seen)
  a_flip_never_reaches_reset :
  assert property (@(posedge clk) reset_seen |-> rst_n_sync == clean_sync)
  else $error("voted reset %b, fault-free chain %b", $sampled(rst_n_sync), $sampled(clean_sync));

  // In reset and in the window, chains that disagree are not reported while the settle flops agree
  `MT_ANTECEDENT(
      mt_formal_reset_sync_checker, a_window_quiet, clk, !reset_seen,
      !clean_second && {settle_first, settle_second} == {{3{clean_first}}, {3{clean_second}}})
  a_window_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen) !clean_second &&
      {settle_first, settle_second} == {{3{clean_first}}, {3{clean_second}}} |-> !mismatch);

  // After the window a flip shows in its own cycle, a flip of a first chain flop in the next one
  `MT_ANTECEDENT(mt_formal_reset_sync_checker, a_flip_reported, clk, !rst_n_async || !reset_seen,
                 clean_second && flipped)
  a_flip_reported :
  assert property (@(posedge clk) disable iff (!rst_n_async || !reset_seen) clean_second && flipped
      |-> ##[0:1] mismatch);

endmodule

bind mt_reset_sync mt_formal_reset_sync_checker u_mt_formal_reset_sync_checker (
    .clk          (clk),
    .rst_n_async  (rst_n_async),
    .rst_n_sync   (rst_n_sync),
    .mismatch     (mismatch),
    .chain_meta   ({chain_c_meta_reg, chain_b_meta_reg, chain_a_meta_reg}),
    .chain_sync   ({chain_c_sync_reg, chain_b_sync_reg, chain_a_sync_reg}),
    .settle_first ({settle_c_first_reg, settle_b_first_reg, settle_a_first_reg}),
    .settle_second({settle_c_second_reg, settle_b_second_reg, settle_a_second_reg})
);
