// Builds the threshold-sum record of a crossing. At position 19 every index is compared with its
// threshold and its energy turned into a 7-bit code. We then count, for every index, the unselected
// cells below it (a log-depth prefix count at positions 32 and 45) and slide each selected code down
// by that count in six power-of-two steps (positions 46 and 47), which packs the codes without gaps.
// At position 57 the map's population count completes the record's body, while the length and the
// cell count of the automatic mode choice come from a separate count chain, so a flip in either
// chain leaves the count and the length in disagreement. The crossing number and error flags join
// at 58.

`include "mt_defs.vh"

module mt_threshold_sel (
    input  wire                                             clk,
    /* verilator lint_off UNUSEDSIGNAL */  // datapath only, nothing to reset
    input  wire                                             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 19 to 58 are used
    input  wire [                                  `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               `MT_CELLS*`MT_ENERGY_W-1:0] energy,
    input  wire [               `MT_CELLS*`MT_THRESH_W-1:0] cfg_threshold,
    input  wire [                           `MT_CNUM_W-1:0] crossing_number,
    input  wire                                             pack_link_err,
    input  wire                                             pack_strobe_err,
    output wire [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    output wire [                          `MT_START_W-1:0] record_length,
    output wire [                      `MT_REC_COUNT_W-1:0] record_cells
);

  localparam CELLS = `MT_CELLS;
  localparam ENERGY_W = `MT_ENERGY_W;
  localparam THRESH_W = `MT_THRESH_W;
  localparam ECODE_W = `MT_ECODE_W;
  localparam MANT_W = `MT_MANT_W;
  localparam EXP_W = `MT_EXP_W;
  localparam CNUM_W = `MT_CNUM_W;
  localparam COUNT_W = `MT_REC_COUNT_W;
  localparam LENGTH_W = `MT_START_W;
  localparam EMPTY_W = `MT_REC_EMPTY_W;
  localparam CODES_W = CELLS * ECODE_W;
  localparam RECORD_W = EMPTY_W + CODES_W;
  localparam RANK_W = COUNT_W;
  localparam STEPS = 6;
  localparam LOW_STEPS = 3;
  localparam [EXP_W:0] EXP_MAX = (1 << EXP_W) - 1;
  localparam [EXP_W:0] EXP_BIAS = MANT_W - 1;

  // Record header fields
  localparam TRUNC_BIT = CNUM_W + COUNT_W;
  localparam MAP_LSB = TRUNC_BIT + 3;

  localparam POS_COMPARE = `MT_TP_SELECT;
  localparam POS_PREFIX_LOW = POS_COMPARE + `MT_SLOT_CYCLES;
  localparam POS_PREFIX_HIGH = POS_PREFIX_LOW + `MT_SLOT_CYCLES;
  localparam POS_SLIDE_LOW = POS_PREFIX_HIGH + 1;
  localparam POS_SLIDE_HIGH = POS_SLIDE_LOW + 1;
  localparam POS_RECORD = `MT_TP_RECORD - 1;
  localparam POS_HEADER = `MT_TP_RECORD_HEADER - 1;

  // Energy code: E itself below 8, else exponent b - 2 and the three bits under the leading one
  function [ECODE_W-1:0] energy_code;
    input [ENERGY_W-1:0] value;
    integer              bit_index;
    reg     [   EXP_W:0] exponent;
    reg     [MANT_W-1:0] mantissa;
    begin
      exponent = {(EXP_W + 1) {1'b0}};
      mantissa = value[MANT_W-1:0];
      for (bit_index = MANT_W; bit_index < ENERGY_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          exponent = bit_index[EXP_W:0] - EXP_BIAS;
          mantissa = value[bit_index-1-:MANT_W];
        end
      end
      if (exponent > EXP_MAX) begin
        energy_code = {ECODE_W{1'b1}};
      end else begin
        energy_code = {exponent[EXP_W-1:0], mantissa};
      end
    end
  endfunction

  // Compare and encode
  //
  // The selection is registered twice: map_reg starts the map chain and count_map_reg the count
  // chain, so a flip in either copy leaves the other one right. Both are kept, so that synthesis
  // does not merge the two copies into one.
  (* keep = "true", dont_touch = "true" *)
  reg [  CELLS-1:0] map_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [  CELLS-1:0] count_map_reg;
  reg [CODES_W-1:0] code_reg;

  genvar index;
  generate
    for (index = 0; index < CELLS; index = index + 1) begin : g_compare
      wire [ENERGY_W-1:0] cell_energy;
      wire [ENERGY_W-1:0] cell_threshold;

      assign cell_energy = energy[index*ENERGY_W+:ENERGY_W];
      assign cell_threshold = {
        {(ENERGY_W - THRESH_W) {1'b0}}, cfg_threshold[index*THRESH_W+:THRESH_W]
      };

      always @(posedge clk) begin
        if (tok_valid[POS_COMPARE]) begin
          map_reg[index]                   <= cell_energy >= cell_threshold;
          count_map_reg[index]             <= cell_energy >= cell_threshold;
          code_reg[index*ECODE_W+:ECODE_W] <= energy_code(cell_energy);
        end
      end
    end
  endgenerate

  // Prefix count of unselected cells, inclusive, Kogge-Stone
  //
  // Level k adds the count 2^k cells lower. Levels 0 to 2 run at POS_PREFIX_LOW and levels 3 to 5 at
  // POS_PREFIX_HIGH; the map and codes ride along.
  wire [CELLS*RANK_W-1:0] level_sum        [0:STEPS];
  reg  [CELLS*RANK_W-1:0] partial_reg;
  reg  [       CELLS-1:0] partial_map_reg;
  reg  [     CODES_W-1:0] partial_code_reg;

  genvar level;
  generate
    for (index = 0; index < CELLS; index = index + 1) begin : g_unselected
      assign level_sum[0][index*RANK_W+:RANK_W] = {{(RANK_W - 1) {1'b0}}, ~count_map_reg[index]};
    end

    for (level = 0; level < STEPS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << level;
      wire [CELLS*RANK_W-1:0] level_in;

      if (level == LOW_STEPS) begin : g_from_reg
        assign level_in = partial_reg;
      end else begin : g_chained
        assign level_in = level_sum[level];
      end

      for (index = 0; index < CELLS; index = index + 1) begin : g_cell
        if (index >= DISTANCE) begin : g_add
          assign level_sum[level+1][index*RANK_W+:RANK_W] =
              level_in[index*RANK_W+:RANK_W] + level_in[(index-DISTANCE)*RANK_W+:RANK_W];
        end else begin : g_pass
          assign level_sum[level+1][index*RANK_W+:RANK_W] = level_in[index*RANK_W+:RANK_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (tok_valid[POS_PREFIX_LOW]) begin
      partial_reg      <= level_sum[LOW_STEPS];
      partial_map_reg  <= map_reg;
      partial_code_reg <= code_reg;
    end
  end

  // Slide distances: unselected cells strictly below each index
  reg  [CELLS*RANK_W-1:0] distance_reg;
  reg  [       CELLS-1:0] slide_map_reg;
  reg  [     CODES_W-1:0] slide_code_reg;
  reg  [     COUNT_W-1:0] count_reg;
  wire [      RANK_W-1:0] unselected_total;
  wire [     COUNT_W-1:0] count_next;

  assign unselected_total = level_sum[STEPS][(CELLS-1)*RANK_W+:RANK_W];
  assign count_next       = CELLS[COUNT_W-1:0] - unselected_total;

  always @(posedge clk) begin
    if (tok_valid[POS_PREFIX_HIGH]) begin
      distance_reg   <= {level_sum[STEPS][(CELLS-1)*RANK_W-1:0], {RANK_W{1'b0}}};
      slide_map_reg  <= partial_map_reg;
      slide_code_reg <= partial_code_reg;
      count_reg      <= count_next;
    end
  end

  // Slide network
  //
  // Step k moves a code down by 2^k when bit k of its distance is set, and the distance travels
  // with the code. Distances grow by at most the gap between two selected cells, so no two codes
  // ever land on one slot.
  wire [       CELLS-1:0] step_valid        [0:STEPS];
  wire [     CODES_W-1:0] step_code         [0:STEPS];
  wire [CELLS*RANK_W-1:0] step_distance     [0:STEPS];
  reg  [       CELLS-1:0] half_valid_reg;
  reg  [     CODES_W-1:0] half_code_reg;
  reg  [CELLS*RANK_W-1:0] half_distance_reg;
  reg  [     COUNT_W-1:0] half_count_reg;

  assign step_valid[0]    = slide_map_reg;
  assign step_code[0]     = slide_code_reg;
  assign step_distance[0] = distance_reg;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam DISTANCE = 1 << step;
      wire [       CELLS-1:0] in_valid;
      wire [     CODES_W-1:0] in_code;
      wire [CELLS*RANK_W-1:0] in_distance;

      if (step == LOW_STEPS) begin : g_from_reg
        assign in_valid    = half_valid_reg;
        assign in_code     = half_code_reg;
        assign in_distance = half_distance_reg;
      end else begin : g_chained
        assign in_valid    = step_valid[step];
        assign in_code     = step_code[step];
        assign in_distance = step_distance[step];
      end

      for (index = 0; index < CELLS; index = index + 1) begin : g_cell
        wire stay;
        wire arrive;

        assign stay                      = in_valid[index] & ~in_distance[index*RANK_W+step];
        assign step_valid[step+1][index] = stay | arrive;

        if (index + DISTANCE < CELLS) begin : g_from_above
          assign arrive = in_valid[index+DISTANCE] & in_distance[(index+DISTANCE)*RANK_W+step];
          assign step_code[step+1][index*ECODE_W+:ECODE_W] = arrive ?
              in_code[(index+DISTANCE)*ECODE_W+:ECODE_W] : in_code[index*ECODE_W+:ECODE_W];
          assign step_distance[step+1][index*RANK_W+:RANK_W] = arrive ?
              in_distance[(index+DISTANCE)*RANK_W+:RANK_W] : in_distance[index*RANK_W+:RANK_W];
        end else begin : g_top
          assign arrive                                      = 1'b0;
          assign step_code[step+1][index*ECODE_W+:ECODE_W]   = in_code[index*ECODE_W+:ECODE_W];
          assign step_distance[step+1][index*RANK_W+:RANK_W] = in_distance[index*RANK_W+:RANK_W];
        end
      end
    end
  endgenerate

  reg  [  CELLS-1:0] packed_map_reg;
  reg  [  CELLS-1:0] half_map_reg;
  reg  [CODES_W-1:0] packed_code_reg;
  reg  [COUNT_W-1:0] packed_count_reg;
  wire [CODES_W-1:0] packed_code_next;

  always @(posedge clk) begin
    if (tok_valid[POS_SLIDE_LOW]) begin
      half_valid_reg    <= step_valid[LOW_STEPS];
      half_code_reg     <= step_code[LOW_STEPS];
      half_distance_reg <= step_distance[LOW_STEPS];
      half_map_reg      <= slide_map_reg;
      half_count_reg    <= count_reg;
    end
  end

  // Slots left empty above the count read zero
  generate
    for (index = 0; index < CELLS; index = index + 1) begin : g_packed
      assign packed_code_next[index*ECODE_W+:ECODE_W] =
          {ECODE_W{step_valid[STEPS][index]}} & step_code[STEPS][index*ECODE_W+:ECODE_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (tok_valid[POS_SLIDE_HIGH]) begin
      packed_map_reg   <= half_map_reg;
      packed_code_reg  <= packed_code_next;
      packed_count_reg <= half_count_reg;
    end
  end

  // Population count of the map chain
  localparam TREE_LEAVES = 1 << STEPS;

  wire [TREE_LEAVES*COUNT_W-1:0] tree_sum  [0:STEPS];
  wire [            COUNT_W-1:0] map_count;

  generate
    for (index = 0; index < TREE_LEAVES; index = index + 1) begin : g_leaf
      if (index < CELLS) begin : g_cell
        assign tree_sum[0][index*COUNT_W+:COUNT_W] = {
          {(COUNT_W - 1) {1'b0}}, packed_map_reg[index]
        };
      end else begin : g_pad
        assign tree_sum[0][index*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end

    for (level = 0; level < STEPS; level = level + 1) begin : g_tree
      localparam NODES = TREE_LEAVES >> (level + 1);
      for (index = 0; index < TREE_LEAVES; index = index + 1) begin : g_node
        if (index < NODES) begin : g_add
          assign tree_sum[level+1][index*COUNT_W+:COUNT_W] =
              tree_sum[level][2*index*COUNT_W+:COUNT_W] +
              tree_sum[level][(2*index+1)*COUNT_W+:COUNT_W];
        end else begin : g_unused
          assign tree_sum[level+1][index*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
        end
      end
    end
  endgenerate

  assign map_count = tree_sum[STEPS][COUNT_W-1:0];

  // Record and length
  //
  // The count is taken from the map on the same edge that writes the map, so the two always
  // match. The length is the count chain's own, and a flip in either chain leaves the count and
  // the length in disagreement, which the buffer cuts to the smaller and flags. The body goes out
  // at POS_RECORD, a cycle ahead of the header, so that the buffer can count the map in a cycle of
  // its own. The crossing number and error bits are only valid with the token at MT_TP_PACK, so
  // they follow at POS_HEADER in a register of their own.
  // The body keeps the record's layout, so its header bits are held at zero and not read
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [RECORD_W-1:0] record_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  CNUM_W-1:0] crossing_reg;
  reg                 link_err_reg;
  reg                 strobe_err_reg;
  reg  [LENGTH_W-1:0] length_reg;
  reg  [ COUNT_W-1:0] cells_reg;
  wire [LENGTH_W-1:0] length_next;

  assign length_next = EMPTY_W[LENGTH_W-1:0] + {packed_count_reg, 3'b000} -
      {3'b000, packed_count_reg};

  always @(posedge clk) begin
    if (tok_valid[POS_RECORD]) begin
      record_reg[MAP_LSB-1:0]        <= {MAP_LSB{1'b0}};
      record_reg[TRUNC_BIT-1:CNUM_W] <= map_count;
      record_reg[EMPTY_W-1:MAP_LSB]  <= packed_map_reg;
      record_reg[RECORD_W-1:EMPTY_W] <= packed_code_reg;
      length_reg                     <= length_next;
      cells_reg                      <= packed_count_reg;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[POS_HEADER]) begin
      crossing_reg   <= crossing_number;
      link_err_reg   <= pack_link_err;
      strobe_err_reg <= pack_strobe_err;
    end
  end

  assign record = {
    record_reg[RECORD_W-1:MAP_LSB],
    strobe_err_reg,
    link_err_reg,
    1'b0,
    record_reg[TRUNC_BIT-1:CNUM_W],
    crossing_reg
  };
  assign record_length = length_reg;
  assign record_cells = cells_reg;

endmodule
