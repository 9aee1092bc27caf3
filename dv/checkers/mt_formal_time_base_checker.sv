// One frame per crossing: each token leaves position L exactly L cycles after it starts
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_time_base_checker (
    input logic           clk,
    input logic           rst_n,
    input logic [`MT_L:0] tok_valid
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;

  // Starts of the last L cycles
  logic [L-1:0] starts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts <= '0;
    end else begin
      starts <= {starts[L-2:0], tok_valid[0]};
    end
  end

  a_one_end_per_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[L] == starts[L-1])
  else
    $error(
        "position %0d is %b, a token started %0d cycles ago is %b",
        L,
        $sampled(
            tok_valid[L]
        ),
        L,
        $sampled(
            starts[L-1]
        )
    );

  `MT_ANTECEDENT(mt_formal_time_base_checker, a_tokens_one_slot_apart, clk, !rst_n || !reset_seen,
                 tok_valid[0])
  a_tokens_one_slot_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[0] |=> !tok_valid[0] [* SLOT - 1])
  else $error("two tokens started less than %0d cycles apart", SLOT);

endmodule

bind mt_time_base mt_formal_time_base_checker u_mt_formal_time_base_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .tok_valid(tok_valid)
);
