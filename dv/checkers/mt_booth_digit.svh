// Booth digit codes of the conv and dense checkers
// Included inside each checker module, so it carries no include guard.

// Code {negate, two, one} of a radix-4 digit from -2 to +2, as mt_booth_recode gives it
function automatic logic [`MT_DIGIT_W-1:0] booth_digit_code(input int value);
  logic [`MT_DIGIT_W-1:0] code = '0;
  code[`MT_DIGIT_NEGATE] = value < 0;
  code[`MT_DIGIT_ONE] = value == 1 || value == -1;
  code[`MT_DIGIT_TWO] = value == 2 || value == -2;
  return code;
endfunction
