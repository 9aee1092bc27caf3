// Convolution of the three 4x4 fraction planes at stride 2, with eight ternary 3x3x3 filters
// (topology A) or four filters of 4-bit weights (topology B). We time-share one set of four
// digit-sum trees, one per output position, over eight passes: one filter a pass in A, and in B
// the high and then the low Booth digit of each filter, where the low pass adds four times the
// high sum in its add stage. Pass p selects its digits at token position 37+p and leaves the
// five-stage pipeline at 41+p, and finished filters wait in slot registers until all
// activations are loaded together at position 48.
`include "mt_defs.vh"

module mt_conv_engine #(
    parameter ACC_W = 16
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the positions of this unit are read from the token line.
    input  wire [                          `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         `MT_CELLS*`MT_FRAC_W-1:0] fraction,
    input  wire [`MT_CONV_WEIGHTS*`MT_WEIGHT_W-1:0] cfg_conv_weight,
    input  wire [      `MT_FILTERS*`MT_SHIFT_W-1:0] cfg_conv_shift,
    input  wire                                     cfg_conv_topology,
    output wire [           `MT_ACTS*`MT_ACT_W-1:0] activation
);

  localparam FRAC_W = `MT_FRAC_W;
  localparam ACT_W = `MT_ACT_W;
  localparam SHIFT_W = `MT_SHIFT_W;
  localparam DIGIT_W = `MT_DIGIT_W;
  localparam FILTERS = `MT_FILTERS;
  localparam FILTERS_B = `MT_FILTERS_B;
  localparam PASSES = FILTERS;
  localparam PLANES = `MT_PLANES;
  localparam PLANE_DIM = `MT_PLANE_DIM;
  localparam KERNEL = `MT_KERNEL;
  localparam OUT_POS = `MT_OUT_POS;
  localparam FILTER_TERMS = PLANES * KERNEL * KERNEL;
  localparam FILTER_DIGIT_W = FILTER_TERMS * DIGIT_W;
  localparam FILTER_ACT_W = OUT_POS * ACT_W;
  localparam ACTS_W = `MT_ACTS * ACT_W;
  localparam ACTS_B_W = `MT_ACTS_B * ACT_W;
  localparam SLOTS_W = (PASSES - 1) * FILTER_ACT_W;
  localparam TREE_W = `MT_CONV_TREE_W;
  localparam POS_W = ACC_W - 1;
  localparam KEEP_W = ACT_W + 1;
  localparam HIGH_SHIFT = 2;
  localparam HIGH_W = TREE_W - HIGH_SHIFT;

  // Token positions of pass 0 in each stage
  localparam SELECT_POS = `MT_TP_CONV;
  localparam ADD_POS = SELECT_POS + 2;
  localparam ROUND_POS = SELECT_POS + 4;
  localparam LOAD_POS = `MT_TP_ACT - 1;

  wire    [`MT_CONV_WEIGHTS_B*DIGIT_W-1:0] low_digit;
  wire    [`MT_CONV_WEIGHTS_B*DIGIT_W-1:0] high_digit;
  wire    [  `MT_CONV_WEIGHTS*DIGIT_W-1:0] ternary_digit;
  wire    [     PASSES*FILTER_DIGIT_W-1:0] pass_digit;
  wire    [            PASSES*SHIFT_W-1:0] pass_shift;
  reg     [            FILTER_DIGIT_W-1:0] digit_reg;
  reg     [            FILTER_DIGIT_W-1:0] digit_next;
  reg     [            OUT_POS*TREE_W-1:0] sum_save_reg;
  wire    [            OUT_POS*TREE_W-1:0] sum_save_next;
  reg     [            OUT_POS*TREE_W-1:0] sum_carry_reg;
  wire    [            OUT_POS*TREE_W-1:0] sum_carry_next;
  reg     [            OUT_POS*HIGH_W-1:0] high_sum_reg;
  wire    [            OUT_POS*HIGH_W-1:0] high_sum_next;
  wire    [            OUT_POS*TREE_W-1:0] filter_sum;
  reg                                      high_in_add;
  wire                                     keep_high;
  reg     [             OUT_POS*POS_W-1:0] positive_reg;
  wire    [             OUT_POS*POS_W-1:0] positive_next;
  reg     [            OUT_POS*KEEP_W-1:0] kept_reg;
  wire    [            OUT_POS*KEEP_W-1:0] kept_next;
  reg     [                   OUT_POS-1:0] over_reg;
  wire    [                   OUT_POS-1:0] over_next;
  reg     [                   SHIFT_W-1:0] shift_reg;
  reg     [                   SHIFT_W-1:0] shift_next;
  wire    [              FILTER_ACT_W-1:0] filter_act;
  reg     [                   SLOTS_W-1:0] slot_reg;
  wire    [                    ACTS_W-1:0] activation_a;
  wire    [                    ACTS_W-1:0] activation_b;
  reg     [                    ACTS_W-1:0] activation_reg;

  integer                                  pass_index;
  integer                                  filter;

  // Digits of every weight in both readings
  mt_booth_recode #(
      .COUNT(`MT_CONV_WEIGHTS_B)
  ) u_recode (
      .weight(cfg_conv_weight),
      .digit_low(low_digit),
      .digit_high(high_digit),
      .ternary_digit(ternary_digit)
  );

  // Digits and shift of each pass
  // The topology bit is read live in every stage. It changes only at position 37 of a
  // crossing, and the crossing before has loaded its activations by then, so every pass of a
  // crossing sees one topology.
  genvar pass;
  generate
    for (pass = 0; pass < PASSES; pass = pass + 1) begin : g_pass
      localparam FILTER_B = pass / 2;
      wire [FILTER_DIGIT_W-1:0] digit_a;
      wire [FILTER_DIGIT_W-1:0] digit_b;

      assign digit_a = ternary_digit[pass*FILTER_DIGIT_W+:FILTER_DIGIT_W];
      if (pass % 2 == 0) begin : g_high
        assign digit_b = high_digit[FILTER_B*FILTER_DIGIT_W+:FILTER_DIGIT_W];
      end else begin : g_low
        assign digit_b = low_digit[FILTER_B*FILTER_DIGIT_W+:FILTER_DIGIT_W];
      end

      assign pass_digit[pass*FILTER_DIGIT_W+:FILTER_DIGIT_W] = cfg_conv_topology ?
          digit_b : digit_a;
      assign pass_shift[pass*SHIFT_W+:SHIFT_W] = cfg_conv_topology ?
          cfg_conv_shift[FILTER_B*SHIFT_W+:SHIFT_W] : cfg_conv_shift[pass*SHIFT_W+:SHIFT_W];
    end
  endgenerate

  // Select stage
  always @(*) begin
    digit_next = {FILTER_DIGIT_W{1'b0}};
    for (pass_index = 0; pass_index < PASSES; pass_index = pass_index + 1) begin
      digit_next = digit_next | ({FILTER_DIGIT_W{tok_valid[SELECT_POS+pass_index]}} &
          pass_digit[pass_index*FILTER_DIGIT_W+:FILTER_DIGIT_W]);
    end
  end

  always @(posedge clk) begin
    digit_reg <= digit_next;
  end

  // Shift one stage ahead of its use
  always @(*) begin
    shift_next = {SHIFT_W{1'b0}};
    for (pass_index = 0; pass_index < PASSES; pass_index = pass_index + 1) begin
      shift_next = shift_next | ({SHIFT_W{tok_valid[ADD_POS+pass_index]}} &
          pass_shift[pass_index*SHIFT_W+:SHIFT_W]);
    end
  end

  always @(posedge clk) begin
    shift_reg <= shift_next;
  end

  // High-digit passes of B in the add stage
  always @(*) begin
    high_in_add = 1'b0;
    for (filter = 0; filter < FILTERS_B; filter = filter + 1) begin
      high_in_add = high_in_add | tok_valid[ADD_POS+2*filter];
    end
  end

  assign keep_high = cfg_conv_topology & high_in_add;

  genvar pos;
  genvar plane;
  genvar kernel_row;
  genvar kernel_col;
  generate
    for (pos = 0; pos < OUT_POS; pos = pos + 1) begin : g_pos
      localparam OUT_ROW = pos / 2;
      localparam OUT_COL = pos % 2;
      // Padding terms are left out, so each tree only has the kernel rows and columns on the plane.
      localparam ROW_FIRST = 1 - OUT_ROW;
      localparam COL_FIRST = 1 - OUT_COL;
      localparam ROWS_USED = KERNEL - ROW_FIRST;
      localparam COLS_USED = KERNEL - COL_FIRST;
      localparam TERMS = PLANES * ROWS_USED * COLS_USED;

      wire [ TERMS*FRAC_W-1:0] window_value;
      wire [TERMS*DIGIT_W-1:0] window_digit;
      wire [       TREE_W-1:0] save;
      wire [       TREE_W-1:0] carry;
      wire [       TREE_W-1:0] high_scaled;
      wire [       TREE_W-1:0] merged_save;
      wire [       TREE_W-2:0] merged_majority;
      wire [       TREE_W-1:0] merged_carry;
      wire [       TREE_W-1:0] sum;
      wire [        POS_W-1:0] limited;
      wire [        ACC_W-1:0] doubled;
      wire [        ACC_W-1:0] shifted;
      wire [        ACT_W-1:0] kept_half;
      wire                     kept_round;
      wire [          ACT_W:0] rounded;

      // Window of fractions under the kernel
      for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane
        for (kernel_row = ROW_FIRST; kernel_row < KERNEL; kernel_row = kernel_row + 1) begin : g_row
          for (
              kernel_col = COL_FIRST; kernel_col < KERNEL; kernel_col = kernel_col + 1
          ) begin : g_col
            localparam TERM = (plane * ROWS_USED + kernel_row - ROW_FIRST) * COLS_USED +
                kernel_col - COL_FIRST;
            localparam CELL = plane * PLANE_DIM * PLANE_DIM +
                (2 * OUT_ROW - 1 + kernel_row) * PLANE_DIM + 2 * OUT_COL - 1 + kernel_col;
            localparam WEIGHT = (plane * KERNEL + kernel_row) * KERNEL + kernel_col;

            assign window_value[TERM*FRAC_W+:FRAC_W]   = fraction[CELL*FRAC_W+:FRAC_W];
            assign window_digit[TERM*DIGIT_W+:DIGIT_W] = digit_reg[WEIGHT*DIGIT_W+:DIGIT_W];
          end
        end
      end

      // Sum stage
      mt_digit_sum #(
          .TERMS  (TERMS),
          .VALUE_W(FRAC_W),
          .SUM_W  (TREE_W)
      ) u_sum (
          .value(window_value),
          .digit(window_digit),
          .sum_save(sum_save_next[pos*TREE_W+:TREE_W]),
          .sum_carry(sum_carry_next[pos*TREE_W+:TREE_W])
      );

      // Add stage
      // A high-digit sum of B is kept for one cycle and enters the low pass as a third
      // operand, times four. In A and in every other pass that operand is zero.
      assign save = sum_save_reg[pos*TREE_W+:TREE_W];
      assign carry = sum_carry_reg[pos*TREE_W+:TREE_W];
      assign high_scaled = {high_sum_reg[pos*HIGH_W+:HIGH_W], {HIGH_SHIFT{1'b0}}};
      assign merged_save = save ^ carry ^ high_scaled;
      assign merged_majority = (save[TREE_W-2:0] & carry[TREE_W-2:0]) |
          (save[TREE_W-2:0] & high_scaled[TREE_W-2:0]) |
          (carry[TREE_W-2:0] & high_scaled[TREE_W-2:0]);
      assign merged_carry = {merged_majority, 1'b0};
      assign filter_sum[pos*TREE_W+:TREE_W] = merged_save + merged_carry;
      assign sum = filter_sum[pos*TREE_W+:TREE_W];
      assign high_sum_next[pos*HIGH_W+:HIGH_W] = {HIGH_W{keep_high}} & sum[HIGH_W-1:0];

      // Clamp and ReLU
      // The tree is wide enough for any sum, so its sign bit is exact. Below zero the
      // activation is zero whether or not the sum was clamped, which leaves only the
      // upper limit of the ACC_W range to apply.
      if (POS_W >= TREE_W - 1) begin : g_wide
        assign limited = {{(POS_W - TREE_W + 1) {1'b0}}, sum[TREE_W-2:0]};
      end else begin : g_narrow
        wire over_range;

        assign over_range = |sum[TREE_W-2:POS_W];
        assign limited = over_range ? {POS_W{1'b1}} : sum[POS_W-1:0];
      end
      assign positive_next[pos*POS_W+:POS_W] = sum[TREE_W-1] ? {POS_W{1'b0}} : limited;

      // Shift stage
      // The sum is doubled so that one shift by sh leaves the half bit at bit 0,
      // which also gives the plain value for sh = 0.
      assign doubled = {positive_reg[pos*POS_W+:POS_W], 1'b0};
      assign shifted = doubled >> shift_reg;
      assign kept_next[pos*KEEP_W+:KEEP_W] = shifted[KEEP_W-1:0];
      assign over_next[pos] = |shifted[ACC_W-1:KEEP_W];

      // Round stage with saturation
      assign kept_half = kept_reg[pos*KEEP_W+1+:ACT_W];
      assign kept_round = kept_reg[pos*KEEP_W];
      assign rounded = {1'b0, kept_half} + {{ACT_W{1'b0}}, kept_round};
      assign filter_act[pos*ACT_W+:ACT_W] = (over_reg[pos] | rounded[ACT_W]) ?
          {ACT_W{1'b1}} : rounded[ACT_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    sum_save_reg  <= sum_save_next;
    sum_carry_reg <= sum_carry_next;
    positive_reg  <= positive_next;
    kept_reg      <= kept_next;
    over_reg      <= over_next;
  end

  always @(posedge clk) begin
    high_sum_reg <= high_sum_next;
  end

  // Finished passes wait for the load
  genvar slot;
  generate
    for (slot = 0; slot < PASSES - 1; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (tok_valid[ROUND_POS+slot]) begin
          slot_reg[slot*FILTER_ACT_W+:FILTER_ACT_W] <= filter_act;
        end
      end
    end
  endgenerate

  // Output arrangement
  // In B the low passes hold the finished filters, so filter f waits in slot 2f+1 and the last
  // one is in the round stage. The upper activations are loaded as zeros rather than masked at
  // the output, because the next crossing may change the topology while these are still valid.
  assign activation_a = {filter_act, slot_reg};

  genvar filter_b;
  generate
    for (filter_b = 0; filter_b < FILTERS_B - 1; filter_b = filter_b + 1) begin : g_filter_b
      assign activation_b[filter_b*FILTER_ACT_W+:FILTER_ACT_W] =
          slot_reg[(2*filter_b+1)*FILTER_ACT_W+:FILTER_ACT_W];
    end
  endgenerate

  assign activation_b[(FILTERS_B-1)*FILTER_ACT_W+:FILTER_ACT_W] = filter_act;
  assign activation_b[ACTS_W-1:ACTS_B_W] = {(ACTS_W - ACTS_B_W) {1'b0}};

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      activation_reg <= {ACTS_W{1'b0}};
    end else if (tok_valid[LOAD_POS]) begin
      activation_reg <= cfg_conv_topology ? activation_b : activation_a;
    end
  end

  assign activation = activation_reg;

endmodule
