// Sum of unsigned values with ternary weights, left in carry-save form (sum modulo 2^SUM_W).
`include "mt_defs.vh"

module mt_ternary_sum #(
    parameter TERMS   = 27,
    parameter VALUE_W = 8,
    parameter SUM_W   = 16
) (
    input  wire [     TERMS*VALUE_W-1:0] value,
    input  wire [TERMS*`MT_WEIGHT_W-1:0] weight,
    output wire [             SUM_W-1:0] sum_save,
    output wire [             SUM_W-1:0] sum_carry
);

  localparam WEIGHT_W = `MT_WEIGHT_W;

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
      wire [WEIGHT_W-1:0] code;
      wire [ VALUE_W-1:0] magnitude;
      wire                plus;
      wire                minus;

      assign code = weight[term*WEIGHT_W+:WEIGHT_W];
      assign magnitude = value[term*VALUE_W+:VALUE_W];
      assign plus = (code == `MT_W_PLUS);
      assign minus = (code == `MT_W_MINUS);
      assign plus_rows[term*SUM_W+:SUM_W] = {
        {(SUM_W - VALUE_W) {1'b0}}, magnitude & {VALUE_W{plus}}
      };
      assign minus_rows[term*SUM_W+:SUM_W] = {
        {(SUM_W - VALUE_W) {1'b0}}, magnitude & {VALUE_W{minus}}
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
