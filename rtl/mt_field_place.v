// Log shifter that moves one packing-table field to its start bit, three shift bits a stage
`include "mt_defs.vh"

module mt_field_place #(
    parameter VALUE_W = 8,
    parameter FRAME_W = 416
) (
    input  wire                   clk,
    input  wire                   low_load,
    input  wire                   mid_load,
    input  wire [    VALUE_W-1:0] value,
    input  wire [`MT_START_W-1:0] start,
    output reg  [    FRAME_W-1:0] placed
);

  localparam LEVELS_PER_STAGE = 3;
  localparam MID_LEVEL = LEVELS_PER_STAGE;
  localparam HIGH_LEVEL = 2 * LEVELS_PER_STAGE;
  localparam START_W = `MT_START_W;

  // Widths after each stage, the value plus the largest shift so far
  localparam LOW_REACH = VALUE_W + (1 << MID_LEVEL) - 1;
  localparam MID_REACH = VALUE_W + (1 << HIGH_LEVEL) - 1;
  localparam LOW_W = LOW_REACH < FRAME_W ? LOW_REACH : FRAME_W;
  localparam MID_W = MID_REACH < FRAME_W ? MID_REACH : FRAME_W;

  reg     [LOW_W-1:0] low_next;
  reg     [LOW_W-1:0] low_reg;
  reg     [MID_W-1:0] mid_next;
  reg     [MID_W-1:0] mid_reg;
  integer             level;

  // Shift bits 0 to 2
  always @(*) begin
    low_next = {LOW_W{1'b0}};
    low_next[VALUE_W-1:0] = value;
    for (level = 0; level < MID_LEVEL; level = level + 1) begin
      if (start[level]) begin
        low_next = low_next << (1 << level);
      end
    end
  end

  always @(posedge clk) begin
    if (low_load) begin
      low_reg <= low_next;
    end
  end

  // Shift bits 3 to 5
  always @(*) begin
    mid_next = {MID_W{1'b0}};
    mid_next[LOW_W-1:0] = low_reg;
    for (level = MID_LEVEL; level < HIGH_LEVEL; level = level + 1) begin
      if (start[level]) begin
        mid_next = mid_next << (1 << level);
      end
    end
  end

  always @(posedge clk) begin
    if (mid_load) begin
      mid_reg <= mid_next;
    end
  end

  // Shift bits 6 to 8, left to the caller's register
  always @(*) begin
    placed = {FRAME_W{1'b0}};
    placed[MID_W-1:0] = mid_reg;
    for (level = HIGH_LEVEL; level < START_W; level = level + 1) begin
      if (start[level]) begin
        placed = placed << (1 << level);
      end
    end
  end

endmodule
