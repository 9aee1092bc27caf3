// Expands the 48 charge codes and scales them by their gains on four shared 4 x 11 multipliers.
// Issue k, at token position 4 + k, takes the four cells of link k through a partial-product stage,
// a carry-propagate stage and a shift stage into a collection bank, which moves to the output bank
// at position 18. The module sum is accumulated beside it in carry-save form and is never resolved here.

`include "mt_defs.vh"

module mt_unpack_calib (
    input  wire                              clk,
    /* verilator lint_off UNUSEDSIGNAL */  // datapath only, nothing to reset
    input  wire                              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 4 to 18 are used
    input  wire [                   `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `MT_CELLS*`MT_CODE_W-1:0] cell_code,
    input  wire [  `MT_CELLS*`MT_GAIN_W-1:0] cfg_gain,
    output wire [`MT_CELLS*`MT_ENERGY_W-1:0] energy,
    output wire [             `MT_SUM_W-1:0] sum_save,
    output wire [             `MT_SUM_W-1:0] sum_carry
);

  localparam LANES = `MT_CELLS_PER_LINK;
  localparam ISSUES = `MT_IN_LINKS;
  localparam CODE_W = `MT_CODE_W;
  localparam EXP_W = `MT_EXP_W;
  localparam MANT_W = `MT_MANT_W;
  localparam GAIN_W = `MT_GAIN_W;
  localparam GAIN_FRAC = `MT_GAIN_FRAC;
  localparam ENERGY_W = `MT_ENERGY_W;
  localparam SUM_W = `MT_SUM_W;

  localparam ISSUE_CODE_W = LANES * CODE_W;
  localparam ISSUE_GAIN_W = LANES * GAIN_W;
  localparam ISSUE_ENERGY_W = LANES * ENERGY_W;
  localparam SIGNIF_W = MANT_W + 1;
  localparam PROD_W = SIGNIF_W + GAIN_W;
  localparam MAX_SHIFT = (1 << EXP_W) - 2;
  localparam SCALED_W = PROD_W + MAX_SHIFT;

  localparam POS_ISSUE = `MT_TP_CELLS;
  localparam POS_SHIFT = POS_ISSUE + 2;
  localparam POS_HOLD = `MT_TP_ENERGY - 1;

  // Issue select
  reg     [ISSUE_CODE_W-1:0] issue_code;
  reg     [ISSUE_GAIN_W-1:0] issue_gain;
  integer                    link;

  always @(*) begin
    issue_code = {ISSUE_CODE_W{1'b0}};
    issue_gain = {ISSUE_GAIN_W{1'b0}};
    for (link = 0; link < ISSUES; link = link + 1) begin
      issue_code = issue_code |
          ({ISSUE_CODE_W{tok_valid[POS_ISSUE+link]}} & cell_code[link*ISSUE_CODE_W+:ISSUE_CODE_W]);
      issue_gain = issue_gain |
          ({ISSUE_GAIN_W{tok_valid[POS_ISSUE+link]}} & cfg_gain[link*ISSUE_GAIN_W+:ISSUE_GAIN_W]);
    end
  end

  // Multiplier lanes
  wire [ISSUE_ENERGY_W-1:0] lane_energy;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CODE_W-1:0] code;
      wire [EXP_W-1:0] exponent;
      wire [SIGNIF_W-1:0] significand;
      wire [EXP_W-1:0] shift;
      wire [GAIN_W-1:0] gain;
      wire [PROD_W-1:0] partial_0;
      wire [PROD_W-1:0] partial_1;
      wire [PROD_W-1:0] partial_2;
      wire [PROD_W-1:0] partial_3;
      wire [PROD_W-1:0] first_save;
      wire [PROD_W-1:0] first_carry;
      wire [PROD_W-1:0] second_save;
      wire [PROD_W-1:0] second_carry;
      /* verilator lint_off UNUSEDSIGNAL */  // the low bits are the floored fraction
      wire [SCALED_W-1:0] scaled;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [PROD_W-1:0] part_save_reg;
      reg [PROD_W-1:0] part_carry_reg;
      reg [EXP_W-1:0] part_shift_reg;
      reg [PROD_W-1:0] product_reg;
      reg [EXP_W-1:0] product_shift_reg;

      // Code expansion
      assign code = issue_code[lane*CODE_W+:CODE_W];
      assign exponent = code[CODE_W-1:MANT_W];
      assign significand = {|exponent, code[MANT_W-1:0]};
      assign shift = (exponent == {EXP_W{1'b0}}) ? {EXP_W{1'b0}} : exponent - 1'b1;
      assign gain = issue_gain[lane*GAIN_W+:GAIN_W];

      // Partial products, compressed to two rows
      assign partial_0 = {{SIGNIF_W{1'b0}}, gain & {GAIN_W{significand[0]}}};
      assign partial_1 = {{(SIGNIF_W - 1) {1'b0}}, gain & {GAIN_W{significand[1]}}, 1'b0};
      assign partial_2 = {{(SIGNIF_W - 2) {1'b0}}, gain & {GAIN_W{significand[2]}}, 2'b0};
      assign partial_3 = {1'b0, gain & {GAIN_W{significand[3]}}, 3'b0};

      assign first_save = partial_0 ^ partial_1 ^ partial_2;
      assign first_carry = {
        (partial_0[PROD_W-2:0] & partial_1[PROD_W-2:0]) |
            (partial_0[PROD_W-2:0] & partial_2[PROD_W-2:0]) |
            (partial_1[PROD_W-2:0] & partial_2[PROD_W-2:0]),
        1'b0
      };
      assign second_save = first_save ^ first_carry ^ partial_3;
      assign second_carry = {
        (first_save[PROD_W-2:0] & first_carry[PROD_W-2:0]) |
            (first_save[PROD_W-2:0] & partial_3[PROD_W-2:0]) |
            (first_carry[PROD_W-2:0] & partial_3[PROD_W-2:0]),
        1'b0
      };

      always @(posedge clk) begin
        part_save_reg  <= second_save;
        part_carry_reg <= second_carry;
        part_shift_reg <= shift;
      end

      // Carry-propagate add
      always @(posedge clk) begin
        product_reg <= part_save_reg + part_carry_reg;
        product_shift_reg <= part_shift_reg;
      end

      // Exponent shift and floor
      assign scaled = {{MAX_SHIFT{1'b0}}, product_reg} << product_shift_reg;
      assign lane_energy[lane*ENERGY_W+:ENERGY_W] = scaled[GAIN_FRAC+:ENERGY_W];
    end
  endgenerate

  // Collection bank
  reg     [`MT_CELLS*ENERGY_W-1:0] collect_reg;
  integer                          slot;

  always @(posedge clk) begin
    for (slot = 0; slot < ISSUES; slot = slot + 1) begin
      if (tok_valid[POS_SHIFT+slot]) begin
        collect_reg[slot*ISSUE_ENERGY_W+:ISSUE_ENERGY_W] <= lane_energy;
      end
    end
  end

  // Module sum accumulator, six rows to two
  wire             acc_first;
  wire             acc_update;
  wire [SUM_W-1:0] acc_save_in;
  wire [SUM_W-1:0] acc_carry_in;
  wire [SUM_W-1:0] row_0;
  wire [SUM_W-1:0] row_1;
  wire [SUM_W-1:0] row_2;
  wire [SUM_W-1:0] row_3;
  wire [SUM_W-1:0] level_a_save;
  wire [SUM_W-1:0] level_a_carry;
  wire [SUM_W-1:0] level_b_save;
  wire [SUM_W-1:0] level_b_carry;
  wire [SUM_W-1:0] level_c_save;
  wire [SUM_W-1:0] level_c_carry;
  wire [SUM_W-1:0] level_d_save;
  wire [SUM_W-1:0] level_d_carry;
  reg  [SUM_W-1:0] acc_save_reg;
  reg  [SUM_W-1:0] acc_carry_reg;

  assign acc_first = tok_valid[POS_SHIFT];
  assign acc_update = |tok_valid[POS_SHIFT+ISSUES-1:POS_SHIFT];
  assign acc_save_in = acc_first ? {SUM_W{1'b0}} : acc_save_reg;
  assign acc_carry_in = acc_first ? {SUM_W{1'b0}} : acc_carry_reg;

  assign row_0 = {{(SUM_W - ENERGY_W) {1'b0}}, lane_energy[0*ENERGY_W+:ENERGY_W]};
  assign row_1 = {{(SUM_W - ENERGY_W) {1'b0}}, lane_energy[1*ENERGY_W+:ENERGY_W]};
  assign row_2 = {{(SUM_W - ENERGY_W) {1'b0}}, lane_energy[2*ENERGY_W+:ENERGY_W]};
  assign row_3 = {{(SUM_W - ENERGY_W) {1'b0}}, lane_energy[3*ENERGY_W+:ENERGY_W]};

  assign level_a_save = row_0 ^ row_1 ^ row_2;
  assign level_a_carry = {
    (row_0[SUM_W-2:0] & row_1[SUM_W-2:0]) |
        (row_0[SUM_W-2:0] & row_2[SUM_W-2:0]) |
        (row_1[SUM_W-2:0] & row_2[SUM_W-2:0]),
    1'b0
  };
  assign level_b_save = row_3 ^ acc_save_in ^ acc_carry_in;
  assign level_b_carry = {
    (row_3[SUM_W-2:0] & acc_save_in[SUM_W-2:0]) |
        (row_3[SUM_W-2:0] & acc_carry_in[SUM_W-2:0]) |
        (acc_save_in[SUM_W-2:0] & acc_carry_in[SUM_W-2:0]),
    1'b0
  };
  assign level_c_save = level_a_save ^ level_a_carry ^ level_b_save;
  assign level_c_carry = {
    (level_a_save[SUM_W-2:0] & level_a_carry[SUM_W-2:0]) |
        (level_a_save[SUM_W-2:0] & level_b_save[SUM_W-2:0]) |
        (level_a_carry[SUM_W-2:0] & level_b_save[SUM_W-2:0]),
    1'b0
  };
  assign level_d_save = level_c_save ^ level_c_carry ^ level_b_carry;
  assign level_d_carry = {
    (level_c_save[SUM_W-2:0] & level_c_carry[SUM_W-2:0]) |
        (level_c_save[SUM_W-2:0] & level_b_carry[SUM_W-2:0]) |
        (level_c_carry[SUM_W-2:0] & level_b_carry[SUM_W-2:0]),
    1'b0
  };

  always @(posedge clk) begin
    if (acc_update) begin
      acc_save_reg  <= level_d_save;
      acc_carry_reg <= level_d_carry;
    end
  end

  // Output bank
  reg [`MT_CELLS*ENERGY_W-1:0] energy_reg;
  reg [             SUM_W-1:0] sum_save_reg;
  reg [             SUM_W-1:0] sum_carry_reg;

  always @(posedge clk) begin
    if (tok_valid[POS_HOLD]) begin
      energy_reg <= collect_reg;
      sum_save_reg <= acc_save_reg;
      sum_carry_reg <= acc_carry_reg;
    end
  end

  assign energy = energy_reg;
  assign sum_save = sum_save_reg;
  assign sum_carry = sum_carry_reg;

endmodule
