// Dense layer from the activations to the 16 latents, with ReLU, scale, rounding shift
// and saturation to LATENT_WIDTH bits. Topology A weighs 32 activations with ternary digits,
// and topology B 16 activations with two radix-4 Booth digits of each 4-bit weight, so both
// give 32 digit terms a latent on the same carry-save trees. Four lanes of a six-stage
// pipeline take the latents in batches of four, batch b entering at token position 49+b and
// leaving at 54+b. Finished batches wait in slot registers until all 16 latents are loaded
// at position 57.
`include "mt_defs.vh"

module mt_dense_quant #(
    parameter ACC_W = 16
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the positions of this unit are read from the token line.
    input  wire [                           `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `MT_ACTS*`MT_ACT_W-1:0] activation,
    input  wire                                      cfg_dense_topology,
    input  wire [`MT_DENSE_WEIGHTS*`MT_WEIGHT_W-1:0] cfg_dense_weight,
    input  wire [       `MT_LATENTS*`MT_SCALE_W-1:0] cfg_dense_scale,
    input  wire [       `MT_LATENTS*`MT_SHIFT_W-1:0] cfg_dense_shift,
    input  wire [                      `MT_LW_W-1:0] cfg_latent_width,
    output wire [  `MT_LATENTS*`MT_LATENT_MAX_W-1:0] latent
);

  localparam ACT_W = `MT_ACT_W;
  localparam ACTS = `MT_ACTS;
  localparam ACTS_B = `MT_ACTS_B;
  localparam TERMS = ACTS;
  localparam WEIGHT_W = `MT_WEIGHT_W;
  localparam DIGIT_W = `MT_DIGIT_W;
  localparam VALUE_W = ACT_W + 2;
  localparam SCALE_W = `MT_SCALE_W;
  localparam SHIFT_W = `MT_SHIFT_W;
  localparam LATENT_W = `MT_LATENT_MAX_W;
  localparam LATENTS = `MT_LATENTS;
  localparam LANES = 4;
  localparam BATCHES = LATENTS / LANES;
  localparam LANE_WEIGHT_W = ACTS * WEIGHT_W;
  localparam BATCH_WEIGHT_W = LANES * LANE_WEIGHT_W;
  localparam LANE_DIGIT_W = TERMS * DIGIT_W;
  localparam BATCH_SCALE_W = LANES * SCALE_W;
  localparam BATCH_SHIFT_W = LANES * SHIFT_W;
  localparam BATCH_LATENT_W = LANES * LATENT_W;
  localparam LATENTS_W = LATENTS * LATENT_W;
  localparam SLOTS_W = (BATCHES - 1) * BATCH_LATENT_W;
  // The tree is exact for every sum of either topology. Above its width the clamp
  // can never act, so the clamped sum keeps the tree width.
  localparam TREE_W = `MT_DENSE_TREE_W;
  localparam CLAMP_W = (ACC_W < TREE_W) ? ACC_W : TREE_W;
  localparam POS_W = CLAMP_W - 1;
  localparam PRODUCT_W = POS_W + SCALE_W;
  localparam KEEP_W = LATENT_W + 1;

  // Token positions of batch 0 in each stage
  localparam SELECT_POS = `MT_TP_DENSE;
  localparam ADD_POS = SELECT_POS + 2;
  localparam SCALE_POS = SELECT_POS + 3;
  localparam ROUND_POS = SELECT_POS + 5;
  localparam LOAD_POS = `MT_TP_LATENT - 1;

  reg     [    BATCH_WEIGHT_W-1:0] batch_weight;
  reg     [LANES*LANE_DIGIT_W-1:0] digit_reg;
  wire    [LANES*LANE_DIGIT_W-1:0] digit_next;
  reg     [     TERMS*VALUE_W-1:0] value_reg;
  wire    [     TERMS*VALUE_W-1:0] value_next;
  reg     [      LANES*TREE_W-1:0] sum_save_reg;
  wire    [      LANES*TREE_W-1:0] sum_save_next;
  reg     [      LANES*TREE_W-1:0] sum_carry_reg;
  wire    [      LANES*TREE_W-1:0] sum_carry_next;
  wire    [      LANES*TREE_W-1:0] sum;
  reg     [       LANES*POS_W-1:0] positive_reg;
  wire    [       LANES*POS_W-1:0] positive_next;
  reg     [   LANES*PRODUCT_W-1:0] product_reg;
  wire    [   LANES*PRODUCT_W-1:0] product_next;
  reg     [      LANES*KEEP_W-1:0] kept_reg;
  wire    [      LANES*KEEP_W-1:0] kept_next;
  reg     [             LANES-1:0] over_reg;
  wire    [             LANES-1:0] over_next;
  reg     [     BATCH_SCALE_W-1:0] scale_reg;
  reg     [     BATCH_SCALE_W-1:0] scale_next;
  reg     [     BATCH_SHIFT_W-1:0] shift_reg;
  reg     [     BATCH_SHIFT_W-1:0] shift_next;
  wire    [          LATENT_W-1:0] limit;
  wire    [    BATCH_LATENT_W-1:0] batch_latent;
  reg     [           SLOTS_W-1:0] slot_reg;
  reg     [         LATENTS_W-1:0] latent_reg;

  integer                          batch;

  // Weights of the batch in turn
  // A lane of B takes the same 64 bits as a lane of A, read as 16 nibbles instead of 32 pairs.
  always @(*) begin
    batch_weight = {BATCH_WEIGHT_W{1'b0}};
    for (batch = 0; batch < BATCHES; batch = batch + 1) begin
      batch_weight = batch_weight | ({BATCH_WEIGHT_W{tok_valid[SELECT_POS+batch]}} &
          cfg_dense_weight[batch*BATCH_WEIGHT_W+:BATCH_WEIGHT_W]);
    end
  end

  // Digits of the batch
  // The topology bit changes only at position 49 of a commit's target token, so all four
  // batches of a crossing are recoded the same way.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_digit
      wire [ACTS_B*DIGIT_W-1:0] digit_low;
      wire [ACTS_B*DIGIT_W-1:0] digit_high;
      wire [  LANE_DIGIT_W-1:0] ternary_digit;

      mt_booth_recode #(
          .COUNT(ACTS_B)
      ) u_recode (
          .weight(batch_weight[lane*LANE_WEIGHT_W+:LANE_WEIGHT_W]),
          .digit_low(digit_low),
          .digit_high(digit_high),
          .ternary_digit(ternary_digit)
      );

      assign digit_next[lane*LANE_DIGIT_W+:LANE_DIGIT_W] =
          cfg_dense_topology ? {digit_high, digit_low} : ternary_digit;
    end
  endgenerate

  always @(posedge clk) begin
    digit_reg <= digit_next;
  end

  // Term values
  // Terms 0 to 15 take activations 0 to 15 in both topologies. Terms 16 to 31 take
  // activations 16 to 31 in A, and in B activations 0 to 15 again, times four for the
  // high Booth digit. Values and digits are registered ahead of the sum stage, which
  // would otherwise hold the input budget, the value mux and the digit select on top of
  // the tree.
  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [ACT_W-1:0] own;

      assign own = activation[term*ACT_W+:ACT_W];
      if (term < ACTS_B) begin : g_low
        assign value_next[term*VALUE_W+:VALUE_W] = {2'b00, own};
      end else begin : g_high
        wire [ACT_W-1:0] shared;

        assign shared = activation[(term-ACTS_B)*ACT_W+:ACT_W];
        assign value_next[term*VALUE_W+:VALUE_W] = cfg_dense_topology ?
            {shared, 2'b00} : {2'b00, own};
      end
    end
  endgenerate

  always @(posedge clk) begin
    value_reg <= value_next;
  end

  // Scales and shifts one stage ahead of their use
  always @(*) begin
    scale_next = {BATCH_SCALE_W{1'b0}};
    shift_next = {BATCH_SHIFT_W{1'b0}};
    for (batch = 0; batch < BATCHES; batch = batch + 1) begin
      scale_next = scale_next | ({BATCH_SCALE_W{tok_valid[ADD_POS+batch]}} &
          cfg_dense_scale[batch*BATCH_SCALE_W+:BATCH_SCALE_W]);
      shift_next = shift_next | ({BATCH_SHIFT_W{tok_valid[SCALE_POS+batch]}} &
          cfg_dense_shift[batch*BATCH_SHIFT_W+:BATCH_SHIFT_W]);
    end
  end

  always @(posedge clk) begin
    scale_reg <= scale_next;
    shift_reg <= shift_next;
  end

  // Largest latent, 2^LW - 1
  assign limit = ~({LATENT_W{1'b1}} << cfg_latent_width);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ PRODUCT_W:0] doubled;
      wire [ PRODUCT_W:0] shifted;
      wire [LATENT_W-1:0] kept_half;
      wire                kept_round;
      wire [  LATENT_W:0] rounded;
      wire                saturate;
      wire                above;

      // Sum stage
      mt_digit_sum #(
          .TERMS  (TERMS),
          .VALUE_W(VALUE_W),
          .SUM_W  (TREE_W)
      ) u_sum (
          .value(value_reg),
          .digit(digit_reg[lane*LANE_DIGIT_W+:LANE_DIGIT_W]),
          .sum_save(sum_save_next[lane*TREE_W+:TREE_W]),
          .sum_carry(sum_carry_next[lane*TREE_W+:TREE_W])
      );

      // Add stage with clamp and ReLU
      // Only the upper side of the clamp is built, because ReLU takes any sum below zero
      // to zero whether it was clamped or not.
      assign sum[lane*TREE_W+:TREE_W] =
          sum_save_reg[lane*TREE_W+:TREE_W] + sum_carry_reg[lane*TREE_W+:TREE_W];
      if (CLAMP_W < TREE_W) begin : g_clamp
        assign above = |sum[lane*TREE_W+POS_W+:TREE_W-1-POS_W];
      end else begin : g_exact
        assign above = 1'b0;
      end
      assign positive_next[lane*POS_W+:POS_W] = sum[lane*TREE_W+TREE_W-1] ? {POS_W{1'b0}} :
          above ? {POS_W{1'b1}} : sum[lane*TREE_W+:POS_W];

      // Scale stage
      assign product_next[lane*PRODUCT_W+:PRODUCT_W] =
          positive_reg[lane*POS_W+:POS_W] * scale_reg[lane*SCALE_W+:SCALE_W];

      // Shift stage
      // The product is doubled so that one shift by sh leaves the half bit at bit 0,
      // which also gives the plain value for sh = 0.
      assign doubled = {product_reg[lane*PRODUCT_W+:PRODUCT_W], 1'b0};
      assign shifted = doubled >> shift_reg[lane*SHIFT_W+:SHIFT_W];
      assign kept_next[lane*KEEP_W+:KEEP_W] = shifted[KEEP_W-1:0];
      assign over_next[lane] = |shifted[PRODUCT_W:KEEP_W];

      // Round stage with saturation
      assign kept_half = kept_reg[lane*KEEP_W+1+:LATENT_W];
      assign kept_round = kept_reg[lane*KEEP_W];
      assign rounded = {1'b0, kept_half} + {{LATENT_W{1'b0}}, kept_round};
      assign saturate = over_reg[lane] | rounded[LATENT_W] | |(rounded[LATENT_W-1:0] & ~limit);
      assign batch_latent[lane*LATENT_W+:LATENT_W] = saturate ? limit : rounded[LATENT_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    sum_save_reg  <= sum_save_next;
    sum_carry_reg <= sum_carry_next;
    positive_reg  <= positive_next;
    product_reg   <= product_next;
    kept_reg      <= kept_next;
    over_reg      <= over_next;
  end

  // Finished batches wait for the load
  genvar slot;
  generate
    for (slot = 0; slot < BATCHES - 1; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (tok_valid[ROUND_POS+slot]) begin
          slot_reg[slot*BATCH_LATENT_W+:BATCH_LATENT_W] <= batch_latent;
        end
      end
    end
  endgenerate

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      latent_reg <= {LATENTS_W{1'b0}};
    end else if (tok_valid[LOAD_POS]) begin
      latent_reg <= {batch_latent, slot_reg};
    end
  end

  assign latent = latent_reg;

endmodule
