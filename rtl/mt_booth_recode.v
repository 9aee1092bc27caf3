// Radix-4 Booth digits of 4-bit two's complement weights, w = 4 high + low, and the digit
// of a ternary weight. Every code is legal: -8 gives high -2 and low 0.
`include "mt_defs.vh"

module mt_booth_recode #(
    parameter COUNT = 1
) (
    input  wire [ COUNT*`MT_NIBBLE_W-1:0] weight,
    output wire [  COUNT*`MT_DIGIT_W-1:0] digit_low,
    output wire [  COUNT*`MT_DIGIT_W-1:0] digit_high,
    output wire [2*COUNT*`MT_DIGIT_W-1:0] ternary_digit
);

  localparam NIBBLE_W = `MT_NIBBLE_W;
  localparam DIGIT_W = `MT_DIGIT_W;
  localparam WEIGHT_W = `MT_WEIGHT_W;

  genvar index;
  generate
    for (index = 0; index < COUNT; index = index + 1) begin : g_weight
      wire [NIBBLE_W-1:0] bits;
      wire [         2:0] low_window;
      wire [         2:0] high_window;

      assign bits = weight[index*NIBBLE_W+:NIBBLE_W];
      assign low_window = {bits[1:0], 1'b0};
      assign high_window = bits[3:1];

      assign digit_low[index*DIGIT_W+:DIGIT_W] = booth_digit(low_window);
      assign digit_high[index*DIGIT_W+:DIGIT_W] = booth_digit(high_window);

      // The same four bits read as two ternary weights
      assign ternary_digit[(2*index)*DIGIT_W+:DIGIT_W] = ternary(bits[WEIGHT_W-1:0]);
      assign ternary_digit[(2*index+1)*DIGIT_W+:DIGIT_W] = ternary(bits[NIBBLE_W-1:WEIGHT_W]);
    end
  endgenerate

  // Window {b(i+1), b(i), b(i-1)} to {negate, two, one}
  function [DIGIT_W-1:0] booth_digit;
    input [2:0] window;
    reg negate;
    reg two;
    reg one;
    begin
      negate = window[2] & ~(window[1] & window[0]);
      one = window[1] ^ window[0];
      two = (window[2] & ~window[1] & ~window[0]) | (~window[2] & window[1] & window[0]);
      booth_digit = 3'b000;
      booth_digit[`MT_DIGIT_NEGATE] = negate;
      booth_digit[`MT_DIGIT_TWO] = two;
      booth_digit[`MT_DIGIT_ONE] = one;
    end
  endfunction

  function [DIGIT_W-1:0] ternary;
    input [WEIGHT_W-1:0] code;
    begin
      ternary = 3'b000;
      ternary[`MT_DIGIT_NEGATE] = (code == `MT_W_MINUS);
      ternary[`MT_DIGIT_ONE] = (code == `MT_W_PLUS) | (code == `MT_W_MINUS);
    end
  endfunction

endmodule
