// Invariants of the convolution engine
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_conv_engine_checker #(
    parameter int ACC_W = 16
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic [                                         `MT_L:0] tok_valid,
    input logic                                                    cfg_conv_topology,
    input logic [`MT_PLANES*`MT_KERNEL*`MT_KERNEL*`MT_DIGIT_W-1:0] digit_reg,
    input logic [                 `MT_OUT_POS*`MT_CONV_TREE_W-1:0] filter_sum,
    input logic [                          `MT_ACTS*`MT_ACT_W-1:0] activation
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
  localparam int SUM_POS = FIRST_POS + 1;
  localparam int ADD_POS = FIRST_POS + 2;
  localparam int VALID_POS = `MT_TP_ACT;
  localparam int LOAD_POS = VALID_POS - 1;
  localparam int LAST_POS = VALID_POS + SLOT - 1;
  localparam int PASSES = `MT_FILTERS;
  localparam int TERMS = `MT_PLANES * `MT_KERNEL * `MT_KERNEL;
  localparam int DIGIT_W = `MT_DIGIT_W;
  localparam int TREE_W = `MT_CONV_TREE_W;
  localparam int OUT_POS = `MT_OUT_POS;
  localparam int ACTS_W = `MT_ACTS * `MT_ACT_W;
  localparam int ACTS_B_W = `MT_ACTS_B * `MT_ACT_W;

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

  // One topology for every pass of a crossing
  // The configuration unit may change the bit only at position 37, where a commit loads the
  // conv group.
  property p_topology_steady;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |tok_valid[LOAD_POS:FIRST_POS+1] |-> $stable(
        cfg_conv_topology
    );
  endproperty
  `MT_ANTECEDENT(mt_conv_engine_checker, a_topology_steady, clk, !rst_n || !reset_seen,
                 |tok_valid[LOAD_POS:FIRST_POS+1])
  a_topology_steady :
  assert property (p_topology_steady)
  else $error("topology changed while a crossing was in the engine");

  // Topology B fills only the low 16 activations
  property p_upper_zero_in_b;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[VALID_POS] && $past(
        cfg_conv_topology
    ) |-> activation[ACTS_W-1:ACTS_B_W] == '0;
  endproperty
  `MT_ANTECEDENT(mt_conv_engine_checker, a_upper_zero_in_b, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS] && $past(cfg_conv_topology))
  a_upper_zero_in_b :
  assert property (p_upper_zero_in_b)
  else $error("upper activations not zero in topology B");

  // Booth digits of B in each digit position
  // Even passes carry the high digits and odd passes the low ones.
  logic high_in_sum;
  logic low_in_sum;
  logic final_in_add;

  always_comb begin
    high_in_sum  = 1'b0;
    low_in_sum   = 1'b0;
    final_in_add = 1'b0;
    for (int pass = 0; pass < PASSES; pass++) begin
      if (pass % 2 == 0) high_in_sum |= tok_valid[SUM_POS+pass];
      else low_in_sum |= tok_valid[SUM_POS+pass];
      if (!cfg_conv_topology || pass % 2 == 1) final_in_add |= tok_valid[ADD_POS+pass];
    end
  end

  `include "mt_booth_digit.svh"

  function automatic logic holds_digit(input logic [TERMS*DIGIT_W-1:0] digits,
                                       input logic [DIGIT_W-1:0] code);
    logic found = 1'b0;
    for (int term = 0; term < TERMS; term++) found |= digits[term*DIGIT_W+:DIGIT_W] == code;
    return found;
  endfunction

  // Digit values -2 to +2 at bits 0 to 4
  logic [4:0] low_held;
  logic [4:0] high_held;

  always_comb begin
    for (int value = -2; value <= 2; value++) begin
      low_held[value+2] = cfg_conv_topology && low_in_sum &&
          holds_digit(digit_reg, booth_digit_code(value));
      high_held[value+2] = cfg_conv_topology && high_in_sum &&
          holds_digit(digit_reg, booth_digit_code(value));
    end
  end

  // Each digit value in each place, nine cover points (mt_booth_digit.svh)
  `MT_BOOTH_DIGIT_COVERS(clk, !rst_n || !reset_seen, low_held, high_held)

  // Clamp to the ACC_W range on each side
  // A finished sum reaches past the ACC_W range only in B and below ACC_W 17.
  if (ACC_W < TREE_W) begin : g_clamp
    logic below;
    logic above;

    always_comb begin
      below = 1'b0;
      above = 1'b0;
      for (int pos = 0; pos < OUT_POS; pos++) begin
        below |= $signed(filter_sum[pos*TREE_W+:TREE_W]) < -(2 ** (ACC_W - 1));
        above |= $signed(filter_sum[pos*TREE_W+:TREE_W]) > 2 ** (ACC_W - 1) - 1;
      end
    end

    c_clamp_below :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) final_in_add && below);
    c_clamp_above :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) final_in_add && above);
  end

endmodule

bind mt_conv_engine mt_conv_engine_checker #(
    .ACC_W(ACC_W)
) u_conv_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .cfg_conv_topology(cfg_conv_topology),
    .digit_reg(digit_reg),
    .filter_sum(filter_sum),
    .activation(activation)
);
