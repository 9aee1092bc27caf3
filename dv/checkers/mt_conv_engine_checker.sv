// Invariants of the convolution engine
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_conv_engine_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic [               `MT_L:0] tok_valid,
    input logic [`MT_ACTS*`MT_ACT_W-1:0] activation
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int FIRST_POS = `MT_TP_CONV;
  localparam int VALID_POS = `MT_TP_ACT;
  localparam int LOAD_POS = VALID_POS - 1;
  localparam int LAST_POS = VALID_POS + SLOT - 1;

  // Tokens one slot apart over the engine's positions
  property p_token_spacing;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        tok_valid[FIRST_POS] |-> !(|tok_valid[FIRST_POS+SLOT-1:FIRST_POS+1]);
  endproperty
  `MT_ANTECEDENT(mt_conv_engine_checker, a_token_spacing, clk, !rst_n || !reset_seen,
                 tok_valid[FIRST_POS])
  a_token_spacing :
  assert property (p_token_spacing)
  else $error("two tokens closer than a slot inside the convolution positions");

  // Stable over the validity window
  property p_window_stable;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |tok_valid[LAST_POS:VALID_POS+1] |-> $stable(
        activation
    );
  endproperty
  `MT_ANTECEDENT(mt_conv_engine_checker, a_window_stable, clk, !rst_n || !reset_seen,
                 |tok_valid[LAST_POS:VALID_POS+1])
  a_window_stable :
  assert property (p_window_stable)
  else $error("activation changed inside its validity window");

  // Changes only after the load position
  property p_load_only;
    @(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) && !$past(
        tok_valid[LOAD_POS]
    ) |-> $stable(
        activation
    );
  endproperty
  `MT_ANTECEDENT(mt_conv_engine_checker, a_load_only, clk, !rst_n || !reset_seen, $past(rst_n)
                 && !$past(tok_valid[LOAD_POS]))
  a_load_only :
  assert property (p_load_only)
  else $error("activation changed without a load");

endmodule

bind mt_conv_engine mt_conv_engine_checker u_conv_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .activation(activation)
);
