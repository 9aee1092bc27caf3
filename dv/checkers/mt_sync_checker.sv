// Bound checker for mt_sync: two-edge latency.
`include "mt_antecedent.svh"

module mt_sync_checker #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  // Edges seen since time 0. Before the second one $past reads the start
  // state, which a random initial state can make look like a released reset.
  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  `MT_ANTECEDENT(mt_sync_checker, a_two_edges, clk, 1'b0, edges == 2 && $past(rst_n, 1) && $past
                 (rst_n, 2))
  a_two_edges :
  assert property (@(posedge clk) edges == 2 && $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ) |-> q == $past(
      d, 2
  ));

endmodule

bind mt_sync mt_sync_checker #(
    .WIDTH(WIDTH)
) u_mt_sync_checker (
    .clk(clk),
    .rst_n(rst_n),
    .d(d),
    .q(q)
);
