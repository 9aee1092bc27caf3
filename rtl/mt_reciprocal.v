// Reciprocal of a normalized divisor D (top bit set): quotient = floor(2^36 / D), 2048 to 4096.
// The load cycle forms 3D and settles the top quotient bit, which is set only for D = 2^24. Each
// step cycle then retires one radix-4 digit by trying D, 2D and 3D against the shifted remainder
// side by side. After load and six steps the quotient holds until the next load.

`include "mt_defs.vh"

module mt_reciprocal (
    input  wire                   clk,
    input  wire                   load,
    input  wire                   step,
    input  wire [  `MT_SUM_W-1:0] divisor,
    output wire [`MT_RECIP_W-1:0] quotient
);

  localparam DIV_W = `MT_SUM_W;
  localparam QUOTIENT_W = `MT_RECIP_W;
  localparam TRIAL_W = DIV_W + 2;
  localparam DIFF_W = TRIAL_W + 1;
  localparam [DIV_W-1:0] UNIT = {1'b1, {(DIV_W - 1) {1'b0}}};

  reg  [     DIV_W-1:0] divisor_reg;
  reg  [   TRIAL_W-1:0] triple_reg;
  reg  [     DIV_W-1:0] remainder_reg;
  reg  [QUOTIENT_W-1:0] quotient_reg;

  wire                  exact;
  wire [   TRIAL_W-1:0] triple;
  wire [   TRIAL_W-1:0] trial;
  wire [   TRIAL_W-1:0] single;
  wire [   TRIAL_W-1:0] double;
  wire [    DIFF_W-1:0] diff_1;
  wire [    DIFF_W-1:0] diff_2;
  wire [    DIFF_W-1:0] diff_3;
  reg  [           1:0] digit;
  reg  [     DIV_W-1:0] remainder_next;

  // 3D and top bit
  assign exact  = (divisor == UNIT);
  assign triple = {2'b00, divisor} + {1'b0, divisor, 1'b0};

  // Digit trials
  assign trial  = {remainder_reg, 2'b00};
  assign single = {2'b00, divisor_reg};
  assign double = {1'b0, divisor_reg, 1'b0};
  assign diff_1 = {1'b0, trial} - {1'b0, single};
  assign diff_2 = {1'b0, trial} - {1'b0, double};
  assign diff_3 = {1'b0, trial} - {1'b0, triple_reg};

  always @(*) begin
    if (!diff_3[DIFF_W-1]) begin
      digit = 2'd3;
      remainder_next = diff_3[DIV_W-1:0];
    end else if (!diff_2[DIFF_W-1]) begin
      digit = 2'd2;
      remainder_next = diff_2[DIV_W-1:0];
    end else if (!diff_1[DIFF_W-1]) begin
      digit = 2'd1;
      remainder_next = diff_1[DIV_W-1:0];
    end else begin
      digit = 2'd0;
      remainder_next = trial[DIV_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (load) begin
      divisor_reg <= divisor;
      triple_reg <= triple;
      remainder_reg <= exact ? {DIV_W{1'b0}} : UNIT;
      quotient_reg <= {{(QUOTIENT_W - 1) {1'b0}}, exact};
    end else if (step) begin
      remainder_reg <= remainder_next;
      quotient_reg  <= {quotient_reg[QUOTIENT_W-3:0], digit};
    end
  end

  assign quotient = quotient_reg;

endmodule
