// Sum of unsigned values times signed digits from -2 to +2, left in carry-save form
// (sum modulo 2^SUM_W). A ternary weight is a digit of -1, 0 or +1, and a 4-bit weight is
// two radix-4 Booth digits (mt_booth_recode), so both encoder topologies share these trees.
`include "mt_defs.vh"

module mt_digit_sum #(
    parameter TERMS   = 27,
    parameter VALUE_W = 8,
    parameter SUM_W   = 17
) (
    input  wire [    TERMS*VALUE_W-1:0] value,
    input  wire [TERMS*`MT_DIGIT_W-1:0] digit,
    output wire [            SUM_W-1:0] sum_save,
    output wire [            SUM_W-1:0] sum_carry
);

  localparam DIGIT_W = `MT_DIGIT_W;
  localparam ROW_W = VALUE_W + 1;

  wire [TERMS*SUM_W-1:0] plus_rows;
  wire [TERMS*SUM_W-1:0] minus_rows;
  wire [      SUM_W-1:0] plus_save;
  wire [      SUM_W-1:0] plus_carry;
  wire [      SUM_W-1:0] minus_save;
  wire [      SUM_W-1:0] minus_carry;
  wire [      SUM_W-1:0] first_save;
  wire [      SUM_W-2:0] first_majority;
  wire [      SUM_W-1:0] first_carry;
  wire [      SUM_W-2:0] second_majority;

  // Split terms by sign
  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [DIGIT_W-1:0] code;
      wire [VALUE_W-1:0] operand;
      wire [  ROW_W-1:0] magnitude;
      wire               negate;

      assign code = digit[term*DIGIT_W+:DIGIT_W];
      assign operand = value[term*VALUE_W+:VALUE_W];
      assign negate = code[`MT_DIGIT_NEGATE];
      assign magnitude = ({ROW_W{code[`MT_DIGIT_ONE]}} & {1'b0, operand}) |
          ({ROW_W{code[`MT_DIGIT_TWO]}} & {operand, 1'b0});
      assign plus_rows[term*SUM_W+:SUM_W] = {
        {(SUM_W - ROW_W) {1'b0}}, magnitude & {ROW_W{~negate}}
      };
      assign minus_rows[term*SUM_W+:SUM_W] = {
        {(SUM_W - ROW_W) {1'b0}}, magnitude & {ROW_W{negate}}
      };
    end
  endgenerate

  mt_csa_tree #(
      .ROWS (TERMS),
      .WIDTH(SUM_W)
  ) u_plus_tree (
      .rows(plus_rows),
      .sum_save(plus_save),
      .sum_carry(plus_carry)
  );

  mt_csa_tree #(
      .ROWS (TERMS),
      .WIDTH(SUM_W)
  ) u_minus_tree (
      .rows(minus_rows),
      .sum_save(minus_save),
      .sum_carry(minus_carry)
  );

  // Subtract the minus pair
  // Each inverted row needs a +1 to become its negative. The empty bit 0 of
  // both carry rows below takes one of them, so no extra adder is needed.
  assign first_save = plus_save ^ plus_carry ^ ~minus_save;
  assign first_majority = (plus_save[SUM_W-2:0] & plus_carry[SUM_W-2:0]) |
      (plus_save[SUM_W-2:0] & ~minus_save[SUM_W-2:0]) |
      (plus_carry[SUM_W-2:0] & ~minus_save[SUM_W-2:0]);
  assign first_carry = {first_majority, 1'b1};

  assign sum_save = first_save ^ first_carry ^ ~minus_carry;
  assign second_majority = (first_save[SUM_W-2:0] & first_carry[SUM_W-2:0]) |
      (first_save[SUM_W-2:0] & ~minus_carry[SUM_W-2:0]) |
      (first_carry[SUM_W-2:0] & ~minus_carry[SUM_W-2:0]);
  assign sum_carry = {second_majority, 1'b1};

endmodule
