// Invariants of the dense layer and quantizer
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_dense_quant_checker #(
    parameter int ACC_W = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                         `MT_L:0] tok_valid,
    input logic                                    cfg_dense_topology,
    input logic [                    `MT_LW_W-1:0] cfg_latent_width,
    input logic [      4*`MT_ACTS*`MT_DIGIT_W-1:0] digit,
    input logic [          4*`MT_DENSE_TREE_W-1:0] sum,
    input logic [`MT_LATENTS*`MT_LATENT_MAX_W-1:0] latent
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
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int FIRST_POS = `MT_TP_DENSE;
  localparam int VALID_POS = `MT_TP_LATENT;
  localparam int LOAD_POS = VALID_POS - 1;
  localparam int LAST_POS = VALID_POS + SLOT - 1;
  localparam int TAIL = LAST_POS - L;
  localparam int LANES = 4;
  localparam int BATCHES = LATENTS / LANES;
  localparam int TERMS = `MT_ACTS;
  localparam int ACTS_B = `MT_ACTS_B;
  localparam int DIGIT_W = `MT_DIGIT_W;
  localparam int TREE_W = `MT_DENSE_TREE_W;
  localparam int SUM_POS = FIRST_POS + 1;
  localparam int ADD_POS = FIRST_POS + 2;

  // The window runs past the token line, so we extend the line here.
  logic [TAIL-1:0] tail_reg;
  logic [LAST_POS-VALID_POS-1:0] window_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_reg <= '0;
    end else begin
      tail_reg <= {tail_reg[TAIL-2:0], tok_valid[L]};
    end
  end

  // Tokens at positions 59 to 70
  assign window_tokens = {tail_reg, tok_valid[L:VALID_POS+1]};

  function automatic bit within_limit(input logic [LATENTS*LATENT_W-1:0] value,
                                      input logic [`MT_LW_W-1:0] width);
    within_limit = 1'b1;
    for (int j = 0; j < LATENTS; j++) begin
      if (int'(value[j*LATENT_W+:LATENT_W]) > (1 << width) - 1) begin
        within_limit = 1'b0;
      end
    end
  endfunction

  // Topology of the digits in the sum stage, recoded one cycle earlier
  logic digit_topology;

  always_ff @(posedge clk) begin
    digit_topology <= cfg_dense_topology;
  end

  `include "mt_booth_digit.svh"

  // A digit of B in the low (terms 0 to 15) or high place (terms 16 to 31) of any lane
  function automatic bit digit_seen(input logic [LANES*TERMS*DIGIT_W-1:0] digits, input bit high,
                                    input int value);
    digit_seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int a = 0; a < ACTS_B; a++) begin
        int term = lane * TERMS + a + (high ? ACTS_B : 0);
        if (digits[term*DIGIT_W+:DIGIT_W] == booth_digit_code(value)) digit_seen = 1'b1;
      end
    end
  endfunction

  // An exact sum of any lane beyond the signed ACC_W range, above or below it
  function automatic bit beyond(input logic [LANES*TREE_W-1:0] sums, input bit above);
    longint high = (longint'(1) << (ACC_W - 1)) - 1;
    longint low = -(longint'(1) << (ACC_W - 1));
    beyond = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      longint value = longint'($signed(sums[lane*TREE_W+:TREE_W]));
      if (above ? value > high : value < low) beyond = 1'b1;
    end
  endfunction

  // Tokens one slot apart over the unit's positions
  property p_token_spacing;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        tok_valid[FIRST_POS] |-> !(|tok_valid[FIRST_POS+SLOT-1:FIRST_POS+1]);
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_token_spacing, clk, !rst_n || !reset_seen,
                 tok_valid[FIRST_POS])
  a_token_spacing :
  assert property (p_token_spacing)
  else $error("two tokens closer than a slot inside the dense positions");

  // Stable over the validity window
  property p_window_stable;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |window_tokens |-> $stable(
        latent
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_window_stable, clk, !rst_n || !reset_seen,
                 |window_tokens)
  a_window_stable :
  assert property (p_window_stable)
  else $error("latent changed inside its validity window");

  // Changes only after the load position
  property p_load_only;
    @(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) && !$past(
        tok_valid[LOAD_POS]
    ) |-> $stable(
        latent
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_load_only, clk, !rst_n || !reset_seen, $past(rst_n)
                 && !$past(tok_valid[LOAD_POS]))
  a_load_only :
  assert property (p_load_only)
  else $error("latent changed without a load");

  // Within 2^LW - 1 while the dense copy of LATENT_WIDTH is still this crossing's
  property p_within_limit;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |tok_valid[FIRST_POS+SLOT-1:VALID_POS] |-> within_limit(
        latent, cfg_latent_width
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_within_limit, clk, !rst_n || !reset_seen,
                 |tok_valid[FIRST_POS+SLOT-1:VALID_POS])
  a_within_limit :
  assert property (p_within_limit)
  else $error("latent above 2^LW - 1 (LW %0d)", cfg_latent_width);

  // One topology for every batch of a crossing
  property p_topology_steady;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |tok_valid[FIRST_POS+BATCHES-1:FIRST_POS+1] |-> $stable(
        cfg_dense_topology
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_topology_steady, clk, !rst_n || !reset_seen,
                 |tok_valid[FIRST_POS+BATCHES-1:FIRST_POS+1])
  a_topology_steady :
  assert property (p_topology_steady)
  else $error("dense topology changed between batches of one crossing");

  // Each Booth digit value of B in each place, in the sum stage, at bits 0 to 4 for -2 to +2
  logic [4:0] low_held;
  logic [4:0] high_held;

  always_comb begin
    for (int value = -2; value <= 2; value++) begin
      low_held[value+2] = |tok_valid[SUM_POS+BATCHES-1:SUM_POS] && digit_topology &&
          digit_seen(digit, 1'b0, value);
      high_held[value+2] = |tok_valid[SUM_POS+BATCHES-1:SUM_POS] && digit_topology &&
          digit_seen(digit, 1'b1, value);
    end
  end

  // Each digit value in each place, nine cover points (mt_booth_digit.svh)
  `MT_BOOTH_DIGIT_COVERS(clk, !rst_n || !reset_seen, low_held, high_held)

  // The clamp on each side in the add stage, which acts only below ACC_W 16
  if (ACC_W < TREE_W) begin : g_clamp
    c_clamp_below :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        |tok_valid[ADD_POS+BATCHES-1:ADD_POS] && beyond(
        sum, 1'b0
    ));
    c_clamp_above :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        |tok_valid[ADD_POS+BATCHES-1:ADD_POS] && beyond(
        sum, 1'b1
    ));
  end

endmodule

bind mt_dense_quant mt_dense_quant_checker #(
    .ACC_W(ACC_W)
) u_dense_quant_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .cfg_dense_topology(cfg_dense_topology),
    .cfg_latent_width(cfg_latent_width),
    .digit(digit_reg),
    .sum(sum),
    .latent(latent)
);
