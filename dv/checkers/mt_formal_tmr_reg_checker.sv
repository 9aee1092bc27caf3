// A flip of one copy of mt_tmr_reg never reaches q, checked against a fault-free register
`include "mt_antecedent.svh"

module mt_formal_tmr_reg_checker #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             en,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] clean_q;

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
      if (en) begin
        clean_q <= d;
      end
    end
  end

  `MT_ANTECEDENT(mt_formal_tmr_reg_checker, a_flip_never_reaches_q, clk, !rst_n, out_of_reset)
  a_flip_never_reaches_q :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> q == clean_q)
  else
    $error("voted output %h differs from the fault-free value %h", $sampled(q), $sampled(clean_q));

endmodule

bind mt_tmr_reg mt_formal_tmr_reg_checker #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_mt_formal_tmr_reg_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .d    (d),
    .q    (q)
);
