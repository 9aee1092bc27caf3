// One output frame per accepted crossing: m_link_strobe exactly L cycles after each token start
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_strobe_checker (
    input logic           clk,
    input logic           rst_n,
    input logic [`MT_L:0] tok_valid,
    input logic           m_link_strobe
);

  localparam int L = `MT_L;

  // Core reset as seen at the ports: from rst_n low to the second edge that samples it high
  logic rst_n_1;
  logic rst_n_2;
  logic in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_1 <= 1'b0;
      rst_n_2 <= 1'b0;
    end else begin
      rst_n_1 <= 1'b1;
      rst_n_2 <= rst_n_1;
    end
  end

  assign in_reset = !(rst_n && rst_n_1 && rst_n_2);

  // Token starts of the last L cycles. The check waits for the first reset,
  // so history_known starts low here rather than at a random value.
  logic [L-1:0] accepted_history;
  logic         history_known = 1'b0;
  logic         expected;

  always @(posedge clk) begin
    if (in_reset) begin
      accepted_history <= '0;
      history_known <= 1'b1;
    end else begin
      accepted_history <= {accepted_history[L-2:0], tok_valid[0]};
    end
  end

  assign expected = accepted_history[L-1];

  `MT_ANTECEDENT(mt_formal_strobe_checker, a_formal_strobe_at_latency, clk, 1'b0,
                 !in_reset && history_known)
  a_formal_strobe_at_latency :
  assert property (@(posedge clk) !in_reset && history_known |-> m_link_strobe == expected)
  else
    $error(
        "m_link_strobe %b, a crossing accepted L cycles ago %b", $sampled(m_link_strobe), expected
    );

endmodule

bind mt_conc mt_formal_strobe_checker u_mt_formal_strobe_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .tok_valid    (tok_valid),
    .m_link_strobe(m_link_strobe)
);
