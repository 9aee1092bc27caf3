// Booth digit codes and digit cover points of the conv and dense checkers
// Included inside each checker module, so the function carries no include guard;
// only the macro definition is guarded.

// Code {negate, two, one} of a radix-4 digit from -2 to +2, as mt_booth_recode gives it
function automatic logic [`MT_DIGIT_W-1:0] booth_digit_code(input int value);
  logic [`MT_DIGIT_W-1:0] code = '0;
  code[`MT_DIGIT_NEGATE] = value < 0;
  code[`MT_DIGIT_ONE] = value == 1 || value == -1;
  code[`MT_DIGIT_TWO] = value == 2 || value == -2;
  return code;
endfunction

// One cover property for each Booth digit value in each place, from LOW and
// HIGH, which hold at bits 0 to 4 whether a digit of -2 to +2 is in the low or
// high place. Each value has a cover statement of its own, because Verilator
// merges the points of one statement over a generate loop. A low digit reads
// bits 1 and 0 of a weight with a zero below them, so it is never +2 and LOW[4]
// has no point. The labels are the point names that dv/coverage/report.py
// looks for; Verilator gives the points the file and line of the macro's use.
`ifndef MT_BOOTH_DIGIT_COVERS
`define MT_BOOTH_DIGIT_COVERS(CLK, OFF, LOW, HIGH) \
  c_low_minus_two : \
  cover property (@(posedge CLK) disable iff (OFF) LOW[0]); \
  c_low_minus_one : \
  cover property (@(posedge CLK) disable iff (OFF) LOW[1]); \
  c_low_zero : \
  cover property (@(posedge CLK) disable iff (OFF) LOW[2]); \
  c_low_plus_one : \
  cover property (@(posedge CLK) disable iff (OFF) LOW[3]); \
  c_high_minus_two : \
  cover property (@(posedge CLK) disable iff (OFF) HIGH[0]); \
  c_high_minus_one : \
  cover property (@(posedge CLK) disable iff (OFF) HIGH[1]); \
  c_high_zero : \
  cover property (@(posedge CLK) disable iff (OFF) HIGH[2]); \
  c_high_plus_one : \
  cover property (@(posedge CLK) disable iff (OFF) HIGH[3]); \
  c_high_plus_two : \
  cover property (@(posedge CLK) disable iff (OFF) HIGH[4]);
`endif
