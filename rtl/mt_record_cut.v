// Cuts a threshold-sum record to its first cut cells in ascending address order. The rank of each
// cell among the selected ones comes from a log-depth prefix count of the map, in two halves on
// rank_low_en and rank_high_en; on cut_en the map, the count, the codes and the record's own
// truncation flag are cut to match.

`include "mt_defs.vh"

module mt_record_cut (
    input  wire                                             clk,
    input  wire                                             rank_low_en,
    input  wire                                             rank_high_en,
    input  wire                                             cut_en,
    /* verilator lint_off UNUSEDSIGNAL */  // the selector never sets the record's own flag
    input  wire [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                      `MT_REC_COUNT_W-1:0] cut,
    input  wire                                             cut_short,
    output wire [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] cut_record
);

  localparam CELLS = `MT_CELLS;
  localparam ECODE_W = `MT_ECODE_W;
  localparam CNUM_W = `MT_CNUM_W;
  localparam COUNT_W = `MT_REC_COUNT_W;
  localparam EMPTY_W = `MT_REC_EMPTY_W;
  localparam RECORD_W = EMPTY_W + CELLS * ECODE_W;
  localparam TRUNC_BIT = CNUM_W + COUNT_W;
  localparam MAP_LSB = TRUNC_BIT + 3;

  // Rank of each cell among the selected ones
  localparam RANK_W = COUNT_W;
  localparam LEVELS = 6;
  localparam LOW_LEVELS = 3;

  wire [       CELLS-1:0] record_map;
  wire [CELLS*RANK_W-1:0] rank_sum         [0:LEVELS];
  reg  [CELLS*RANK_W-1:0] rank_partial_reg;
  reg  [CELLS*RANK_W-1:0] rank_reg;

  assign record_map = record[EMPTY_W-1:MAP_LSB];

  genvar index;
  genvar level;
  generate
    for (index = 0; index < CELLS; index = index + 1) begin : g_rank_in
      assign rank_sum[0][index*RANK_W+:RANK_W] = {{(RANK_W - 1) {1'b0}}, record_map[index]};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << level;
      wire [CELLS*RANK_W-1:0] level_in;

      if (level == LOW_LEVELS) begin : g_from_reg
        assign level_in = rank_partial_reg;
      end else begin : g_chained
        assign level_in = rank_sum[level];
      end

      for (index = 0; index < CELLS; index = index + 1) begin : g_cell
        if (index >= DISTANCE) begin : g_add
          assign rank_sum[level+1][index*RANK_W+:RANK_W] =
              level_in[index*RANK_W+:RANK_W] + level_in[(index-DISTANCE)*RANK_W+:RANK_W];
        end else begin : g_pass
          assign rank_sum[level+1][index*RANK_W+:RANK_W] = level_in[index*RANK_W+:RANK_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rank_low_en) begin
      rank_partial_reg <= rank_sum[LOW_LEVELS];
    end
    if (rank_high_en) begin
      rank_reg <= rank_sum[LEVELS];
    end
  end

  // Inclusive rank at or below cut keeps the cell; slots from cut up are cleared
  wire [RECORD_W-1:0] cut_record_next;
  reg  [RECORD_W-1:0] cut_record_reg;

  generate
    for (index = 0; index < CELLS; index = index + 1) begin : g_cut
      assign cut_record_next[MAP_LSB+index] =
          record_map[index] & (rank_reg[index*RANK_W+:RANK_W] <= cut);
      assign cut_record_next[EMPTY_W+index*ECODE_W+:ECODE_W] =
          {ECODE_W{index < cut}} & record[EMPTY_W+index*ECODE_W+:ECODE_W];
    end
  endgenerate

  assign cut_record_next[CNUM_W-1:0]            = record[CNUM_W-1:0];
  assign cut_record_next[TRUNC_BIT-1:CNUM_W]    = cut;
  assign cut_record_next[TRUNC_BIT]             = cut_short;
  assign cut_record_next[MAP_LSB-1:TRUNC_BIT+1] = record[MAP_LSB-1:TRUNC_BIT+1];

  always @(posedge clk) begin
    if (cut_en) begin
      cut_record_reg <= cut_record_next;
    end
  end

  assign cut_record = cut_record_reg;

endmodule
