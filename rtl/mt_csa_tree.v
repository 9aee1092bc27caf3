// Carry-save tree: reduces ROWS operands to a save and carry pair, sum modulo 2^WIDTH.
module mt_csa_tree #(
    parameter ROWS  = 3,
    parameter WIDTH = 16
) (
    input  wire [ROWS*WIDTH-1:0] rows,
    output wire [     WIDTH-1:0] sum_save,
    output wire [     WIDTH-1:0] sum_carry
);

  // Each level of full adders turns every three rows into two.
  function integer rows_after;
    input integer rows_in;
    input integer levels;
    integer remaining;
    integer level;
    begin
      remaining = rows_in;
      for (level = 0; level < levels; level = level + 1) begin
        remaining = remaining - remaining / 3;
      end
      rows_after = remaining;
    end
  endfunction

  function integer tree_levels;
    input integer rows_in;
    integer remaining;
    begin
      remaining   = rows_in;
      tree_levels = 0;
      while (remaining > 2) begin
        remaining   = remaining - remaining / 3;
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  // Row offset of each level in the flat level vector
  function integer level_offset;
    input integer rows_in;
    input integer levels;
    integer level;
    begin
      level_offset = 0;
      for (level = 0; level < levels; level = level + 1) begin
        level_offset = level_offset + rows_after(rows_in, level);
      end
    end
  endfunction

  localparam LEVELS = tree_levels(ROWS);
  localparam TOTAL_ROWS = level_offset(ROWS, LEVELS + 1);
  localparam LAST_OFFSET = level_offset(ROWS, LEVELS);
  localparam LAST_ROWS = rows_after(ROWS, LEVELS);

  wire [TOTAL_ROWS*WIDTH-1:0] level_rows;

  assign level_rows[ROWS*WIDTH-1:0] = rows;

  genvar level;
  genvar group;
  genvar spare;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam IN_ROWS = rows_after(ROWS, level);
      localparam GROUPS = IN_ROWS / 3;
      localparam IN_BASE = level_offset(ROWS, level) * WIDTH;
      localparam OUT_BASE = level_offset(ROWS, level + 1) * WIDTH;

      // Full adders
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] in_a;
        wire [WIDTH-1:0] in_b;
        wire [WIDTH-1:0] in_c;
        wire [WIDTH-2:0] majority;

        assign in_a = level_rows[IN_BASE+(3*group)*WIDTH+:WIDTH];
        assign in_b = level_rows[IN_BASE+(3*group+1)*WIDTH+:WIDTH];
        assign in_c = level_rows[IN_BASE+(3*group+2)*WIDTH+:WIDTH];
        assign majority = (in_a[WIDTH-2:0] & in_b[WIDTH-2:0]) |
            (in_a[WIDTH-2:0] & in_c[WIDTH-2:0]) | (in_b[WIDTH-2:0] & in_c[WIDTH-2:0]);
        assign level_rows[OUT_BASE+(2*group)*WIDTH+:WIDTH] = in_a ^ in_b ^ in_c;
        assign level_rows[OUT_BASE+(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      // Rows left over pass to the next level
      for (spare = 0; spare < IN_ROWS - 3 * GROUPS; spare = spare + 1) begin : g_spare
        assign level_rows[OUT_BASE+(2*GROUPS+spare)*WIDTH+:WIDTH] =
            level_rows[IN_BASE+(3*GROUPS+spare)*WIDTH+:WIDTH];
      end
    end

    // Result pair
    if (LAST_ROWS == 1) begin : g_single
      assign sum_save  = level_rows[LAST_OFFSET*WIDTH+:WIDTH];
      assign sum_carry = {WIDTH{1'b0}};
    end else begin : g_pair
      assign sum_save  = level_rows[LAST_OFFSET*WIDTH+:WIDTH];
      assign sum_carry = level_rows[(LAST_OFFSET+1)*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
