// The field shifter puts every bit of a field at its start bit, the twin of its proof
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_field_place_checker #(
    parameter int VALUE_W = 8,
    parameter int FRAME_W = 416
) (
    input logic                   clk,
    input logic                   low_load,
    input logic                   mid_load,
    input logic [    VALUE_W-1:0] value,
    input logic [`MT_START_W-1:0] start,
    input logic [    FRAME_W-1:0] placed
);

  localparam int START_W = `MT_START_W;
  localparam int WIDE_W = FRAME_W + (1 << START_W);

  // Value and start through the two loads
  logic [VALUE_W-1:0] low_value;
  logic [VALUE_W-1:0] mid_value;
  logic [START_W-1:0] low_start;
  logic [START_W-1:0] mid_start;
  logic               low_valid;
  logic               mid_valid;
  logic [ WIDE_W-1:0] expected;

  // The shifter has no reset, so the checker starts empty by its own initial value
  initial begin
    low_valid = 1'b0;
    mid_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (low_load) begin
      low_value <= value;
      low_start <= start;
      low_valid <= 1'b1;
    end
    if (mid_load) begin
      mid_value <= low_value;
      mid_start <= low_start;
      mid_valid <= low_valid;
    end
  end

  assign expected = WIDE_W'(mid_value) << start;

  // A start changed between the loads mixes two tables, which only a commit mid-token can do
  `MT_ANTECEDENT(mt_formal_field_place_checker, a_field_at_start, clk, 1'b0,
                 mid_valid && start == mid_start)
  a_field_at_start :
  assert property (@(posedge clk) mid_valid && start == mid_start |-> placed == expected[FRAME_W-1:0])
  else $error("field placed at the wrong bits for start %0d", $sampled(start));

endmodule

bind mt_field_place mt_formal_field_place_checker #(
    .VALUE_W(VALUE_W),
    .FRAME_W(FRAME_W)
) u_mt_formal_field_place_checker (
    .clk     (clk),
    .low_load(low_load),
    .mid_load(mid_load),
    .value   (value),
    .start   (start),
    .placed  (placed)
);
