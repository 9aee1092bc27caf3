// A flip in one chain flop of mt_reset_sync never reaches rst_n_sync, checked against a fault-free chain
`include "mt_antecedent.svh"

module mt_formal_reset_sync_checker (
    input logic clk,
    input logic rst_n_async,
    input logic rst_n_sync
);

  logic clean_meta;
  logic clean_sync;

  // Both chains start from random values, so the comparison waits for the first reset
  logic reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      clean_meta <= 1'b0;
      clean_sync <= 1'b0;
    end else begin
      clean_meta <= 1'b1;
      clean_sync <= clean_meta;
    end
  end

  `MT_ANTECEDENT(mt_formal_reset_sync_checker, a_flip_never_reaches_reset, clk, 1'b0, reset_seen)
  a_flip_never_reaches_reset :
  assert property (@(posedge clk) reset_seen |-> rst_n_sync == clean_sync)
  else $error("voted reset %b, fault-free chain %b", $sampled(rst_n_sync), $sampled(clean_sync));

endmodule

bind mt_reset_sync mt_formal_reset_sync_checker u_mt_formal_reset_sync_checker (
    .clk        (clk),
    .rst_n_async(rst_n_async),
    .rst_n_sync (rst_n_sync)
);
