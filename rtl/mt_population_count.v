// Population count in carry-save form: the ones of BITS come out as a save and a carry row whose
// sum, modulo 2^WIDTH, is their number. We reduce by columns: each level of full adders turns every
// three bits of a column into one bit there and one in the next column up, so the count of 48 bits
// takes seven levels where a tree of whole rows would take nine.
module mt_population_count #(
    parameter BITS  = 48,
    parameter WIDTH = 6
) (
    input  wire [ BITS-1:0] bits,
    output wire [WIDTH-1:0] count_save,
    output wire [WIDTH-1:0] count_carry
);

  // Column heights, one 32-bit word each, in one vector
  localparam HEIGHT_W = 32;

  // Heights after a number of levels; carries out of the top column are dropped
  function [WIDTH*HEIGHT_W-1:0] heights_after;
    input integer levels;
    reg     [WIDTH*HEIGHT_W-1:0] heights;
    integer                      level;
    integer                      column;
    integer                      height;
    integer                      carries;
    begin
      heights = {WIDTH * HEIGHT_W{1'b0}};
      heights[HEIGHT_W-1:0] = BITS;
      for (level = 0; level < levels; level = level + 1) begin
        carries = 0;
        for (column = 0; column < WIDTH; column = column + 1) begin
          height = heights[column*HEIGHT_W+:HEIGHT_W];
          heights[column*HEIGHT_W+:HEIGHT_W] = height / 3 + height % 3 + carries;
          carries = height / 3;
        end
      end
      heights_after = heights;
    end
  endfunction

  function integer height_at;
    input integer level;
    input integer column;
    reg [WIDTH*HEIGHT_W-1:0] heights;
    begin
      heights   = heights_after(level);
      height_at = heights[column*HEIGHT_W+:HEIGHT_W];
    end
  endfunction

  function integer tree_levels;
    input integer first_height;
    integer column;
    integer tallest;
    begin
      tree_levels = 0;
      tallest = first_height;
      while (tallest > 2) begin
        tree_levels = tree_levels + 1;
        tallest = 0;
        for (column = 0; column < WIDTH; column = column + 1) begin
          if (height_at(tree_levels, column) > tallest) begin
            tallest = height_at(tree_levels, column);
          end
        end
      end
    end
  endfunction

  // Position of a column's first bit in the flat vector of all levels
  function integer offset_of;
    input integer level;
    input integer column;
    integer earlier_level;
    integer earlier_column;
    begin
      offset_of = 0;
      for (earlier_level = 0; earlier_level <= level; earlier_level = earlier_level + 1) begin
        for (earlier_column = 0; earlier_column < WIDTH; earlier_column = earlier_column + 1) begin
          if (earlier_level < level || earlier_column < column) begin
            offset_of = offset_of + height_at(earlier_level, earlier_column);
          end
        end
      end
    end
  endfunction

  localparam LEVELS = tree_levels(BITS);
  localparam TOTAL_BITS = offset_of(LEVELS + 1, 0);

  wire [TOTAL_BITS-1:0] level_bits;

  assign level_bits[BITS-1:0] = bits;

  // Each column of a level: sums of its own full adders, the bits left over, carries from below
  genvar level;
  genvar column;
  genvar adder;
  genvar spare;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (column = 0; column < WIDTH; column = column + 1) begin : g_column
        localparam IN_HEIGHT = height_at(level - 1, column);
        localparam ADDERS = IN_HEIGHT / 3;
        localparam SPARES = IN_HEIGHT % 3;
        localparam IN_BASE = offset_of(level - 1, column);
        localparam OUT_BASE = offset_of(level, column);

        for (adder = 0; adder < ADDERS; adder = adder + 1) begin : g_sum
          assign level_bits[OUT_BASE+adder] = ^level_bits[IN_BASE+3*adder+:3];
        end

        for (spare = 0; spare < SPARES; spare = spare + 1) begin : g_spare
          assign level_bits[OUT_BASE+ADDERS+spare] = level_bits[IN_BASE+3*ADDERS+spare];
        end

        if (column > 0) begin : g_carries
          localparam BELOW_ADDERS = height_at(level - 1, column - 1) / 3;
          localparam BELOW_BASE = offset_of(level - 1, column - 1);

          for (adder = 0; adder < BELOW_ADDERS; adder = adder + 1) begin : g_carry
            wire [2:0] trio;

            assign trio = level_bits[BELOW_BASE+3*adder+:3];
            assign level_bits[OUT_BASE+ADDERS+SPARES+adder] =
                (trio[0] & trio[1]) | (trio[0] & trio[2]) | (trio[1] & trio[2]);
          end
        end
      end
    end

    // Result rows
    for (column = 0; column < WIDTH; column = column + 1) begin : g_result
      localparam HEIGHT = height_at(LEVELS, column);
      localparam BASE = offset_of(LEVELS, column);

      if (HEIGHT == 0) begin : g_none
        assign count_save[column]  = 1'b0;
        assign count_carry[column] = 1'b0;
      end else if (HEIGHT == 1) begin : g_one
        assign count_save[column]  = level_bits[BASE];
        assign count_carry[column] = 1'b0;
      end else begin : g_two
        assign count_save[column]  = level_bits[BASE];
        assign count_carry[column] = level_bits[BASE+1];
      end
    end
  endgenerate

endmodule
