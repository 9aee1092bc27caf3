// Convolution of the three 4x4 fraction planes with eight ternary 3x3x3 filters at stride 2.
// We time-share one set of four adder trees, one per output position, over the filters.
// Filter f has its weights selected at token position 37+f and leaves the five-stage
// pipeline at 41+f. Finished filters wait in slot registers until all 32 activations are
// loaded together at position 48.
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                     cfg_conv_topology,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           `MT_ACTS*`MT_ACT_W-1:0] activation
);

  localparam FRAC_W = `MT_FRAC_W;
  localparam ACT_W = `MT_ACT_W;
  localparam SHIFT_W = `MT_SHIFT_W;
  localparam WEIGHT_W = `MT_WEIGHT_W;
  localparam FILTERS = `MT_FILTERS;
  localparam PLANES = `MT_PLANES;
  localparam PLANE_DIM = `MT_PLANE_DIM;
  localparam KERNEL = `MT_KERNEL;
  localparam OUT_POS = `MT_OUT_POS;
  localparam FILTER_TERMS = PLANES * KERNEL * KERNEL;
  localparam FILTER_WEIGHT_W = FILTER_TERMS * WEIGHT_W;
  localparam FILTER_ACT_W = OUT_POS * ACT_W;
  localparam ACTS_W = `MT_ACTS * ACT_W;
  localparam SLOTS_W = (FILTERS - 1) * FILTER_ACT_W;
  localparam POS_W = ACC_W - 1;
  localparam KEEP_W = ACT_W + 1;

  // Token positions of filter 0 in each stage
  localparam SELECT_POS = `MT_TP_CONV;
  localparam ADD_POS = SELECT_POS + 2;
  localparam ROUND_POS = SELECT_POS + 4;
  localparam LOAD_POS = `MT_TP_ACT - 1;

  reg     [FILTER_WEIGHT_W-1:0] weight_reg;
  reg     [FILTER_WEIGHT_W-1:0] weight_next;
  reg     [  OUT_POS*ACC_W-1:0] sum_save_reg;
  wire    [  OUT_POS*ACC_W-1:0] sum_save_next;
  reg     [  OUT_POS*ACC_W-1:0] sum_carry_reg;
  wire    [  OUT_POS*ACC_W-1:0] sum_carry_next;
  reg     [  OUT_POS*POS_W-1:0] positive_reg;
  wire    [  OUT_POS*POS_W-1:0] positive_next;
  reg     [ OUT_POS*KEEP_W-1:0] kept_reg;
  wire    [ OUT_POS*KEEP_W-1:0] kept_next;
  reg     [        OUT_POS-1:0] over_reg;
  wire    [        OUT_POS-1:0] over_next;
  reg     [        SHIFT_W-1:0] shift_reg;
  reg     [        SHIFT_W-1:0] shift_next;
  wire    [   FILTER_ACT_W-1:0] filter_act;
  reg     [        SLOTS_W-1:0] slot_reg;
  reg     [         ACTS_W-1:0] activation_reg;

  integer                       filter;

  // Weights of the filter in turn
  always @(*) begin
    weight_next = {FILTER_WEIGHT_W{1'b0}};
    for (filter = 0; filter < FILTERS; filter = filter + 1) begin
      weight_next = weight_next | ({FILTER_WEIGHT_W{tok_valid[SELECT_POS+filter]}} &
          cfg_conv_weight[filter*FILTER_WEIGHT_W+:FILTER_WEIGHT_W]);
    end
  end

  always @(posedge clk) begin
    weight_reg <= weight_next;
  end

  // Shift one stage ahead of its use
  always @(*) begin
    shift_next = {SHIFT_W{1'b0}};
    for (filter = 0; filter < FILTERS; filter = filter + 1) begin
      shift_next = shift_next | ({SHIFT_W{tok_valid[ADD_POS+filter]}} &
          cfg_conv_shift[filter*SHIFT_W+:SHIFT_W]);
    end
  end

  always @(posedge clk) begin
    shift_reg <= shift_next;
  end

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

      wire [  TERMS*FRAC_W-1:0] window_value;
      wire [TERMS*WEIGHT_W-1:0] window_weight;
      wire [         ACC_W-1:0] sum;
      wire [         ACC_W-1:0] doubled;
      wire [         ACC_W-1:0] shifted;
      wire [         ACT_W-1:0] kept_half;
      wire                      kept_round;
      wire [           ACT_W:0] rounded;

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

            assign window_value[TERM*FRAC_W+:FRAC_W] = fraction[CELL*FRAC_W+:FRAC_W];
            assign window_weight[TERM*WEIGHT_W+:WEIGHT_W] = weight_reg[WEIGHT*WEIGHT_W+:WEIGHT_W];
          end
        end
      end

      // Sum stage
      mt_ternary_sum #(
          .TERMS  (TERMS),
          .VALUE_W(FRAC_W),
          .SUM_W  (ACC_W)
      ) u_sum (
          .value(window_value),
          .weight(window_weight),
          .sum_save(sum_save_next[pos*ACC_W+:ACC_W]),
          .sum_carry(sum_carry_next[pos*ACC_W+:ACC_W])
      );

      // Add stage with ReLU
      assign sum = sum_save_reg[pos*ACC_W+:ACC_W] + sum_carry_reg[pos*ACC_W+:ACC_W];
      assign positive_next[pos*POS_W+:POS_W] = sum[ACC_W-1] ? {POS_W{1'b0}} : sum[POS_W-1:0];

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

  // Finished filters wait for the load
  genvar slot;
  generate
    for (slot = 0; slot < FILTERS - 1; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (tok_valid[ROUND_POS+slot]) begin
          slot_reg[slot*FILTER_ACT_W+:FILTER_ACT_W] <= filter_act;
        end
      end
    end
  endgenerate

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      activation_reg <= {ACTS_W{1'b0}};
    end else if (tok_valid[LOAD_POS]) begin
      activation_reg <= {filter_act, slot_reg};
    end
  end

  assign activation = activation_reg;

endmodule
