// The packer's field shifter puts every bit of a field at its start bit and nowhere else
`include "mt_defs.vh"

module field_place_harness #(
    parameter int VALUE_W = 12,
    parameter int FRAME_W = 4 * `MT_LINK_W
) (
    input logic                   clk,
    input logic                   low_load,
    input logic                   mid_load,
    input logic [    VALUE_W-1:0] value,
    input logic [`MT_START_W-1:0] start
);

  localparam int START_W = `MT_START_W;
  localparam int WIDE_W = FRAME_W + (1 << START_W);

  logic [FRAME_W-1:0] placed;

  mt_field_place #(
      .VALUE_W(VALUE_W),
      .FRAME_W(FRAME_W)
  ) u_place (
      .clk     (clk),
      .low_load(low_load),
      .mid_load(mid_load),
      .value   (value),
      .start   (start),
      .placed  (placed)
  );

  // Value through the two loads, start held for the run
  logic [VALUE_W-1:0] low_value;
  logic [VALUE_W-1:0] mid_value;
  logic               low_valid;
  logic               mid_valid;
  logic [START_W-1:0] start_before;
  logic               started;
  logic [ WIDE_W-1:0] expected;

  initial begin
    started = 1'b0;
    low_valid = 1'b0;
    mid_valid = 1'b0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    start_before <= start;
    if (low_load) begin
      low_value <= value;
      low_valid <= 1'b1;
    end
    if (mid_load) begin
      mid_value <= low_value;
      mid_valid <= low_valid;
    end
  end

  assign expected = WIDE_W'(mid_value) << start;

  always @(*) begin
    if (started) begin
      assume (start == start_before);
    end
  end

  always @(posedge clk) begin
    if (mid_valid) begin
      assert (placed == expected[FRAME_W-1:0]);
    end
  end

endmodule

