// Invariants of the threshold-sum selector's record
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_threshold_sel_checker (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic [                                  `MT_L:0] tok_valid,
    input logic [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    input logic [                          `MT_START_W-1:0] record_length,
    input logic [                      `MT_REC_COUNT_W-1:0] record_cells,
    input logic [                      `MT_REC_COUNT_W-1:0] packed_count,
    input logic [                            `MT_CELLS-1:0] packed_map
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int CELLS = `MT_CELLS;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int EMPTY_W = `MT_REC_EMPTY_W;
  localparam int RECORD_W = EMPTY_W + CELLS * ECODE_W;
  localparam int TRUNC_BIT = CNUM_W + COUNT_W;
  localparam int MAP_LSB = TRUNC_BIT + 3;
  localparam int VALID_POS = `MT_TP_RECORD;
  localparam int HEADER_POS = `MT_TP_RECORD - 1;

  logic [ COUNT_W-1:0] count;
  logic [RECORD_W-1:0] above_length;
  logic                length_agrees;

  assign count         = record[TRUNC_BIT-1:CNUM_W];
  assign above_length  = record >> record_length;
  assign length_agrees = int'(record_length) == EMPTY_W + ECODE_W * int'(count);

  `MT_ANTECEDENT(mt_threshold_sel_checker, a_count_is_map, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS])
  a_count_is_map :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[VALID_POS] |-> count == $countones(
      record[MAP_LSB+:CELLS]
  ))
  else $error("record count does not match its map");

  `MT_ANTECEDENT(mt_threshold_sel_checker, a_length, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS])
  a_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[VALID_POS] |->
      int'(record_length) == EMPTY_W + ECODE_W * int'(count))
  else $error("record length is not 69 + 7 x count");

  `MT_ANTECEDENT(mt_threshold_sel_checker, a_zero_above_length, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS])
  a_zero_above_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[VALID_POS] |-> above_length == '0)
  else $error("record bits above its length are not zero");

  `MT_ANTECEDENT(mt_threshold_sel_checker, a_not_truncated, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS])
  a_not_truncated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[VALID_POS] |-> !record[TRUNC_BIT])
  else $error("the selector set a record's truncation flag");

  // The count chain and the map chain agree as the record is written
  `MT_ANTECEDENT(mt_threshold_sel_checker, a_chains_agree, clk, !rst_n || !reset_seen,
                 tok_valid[HEADER_POS])
  a_chains_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[HEADER_POS] |->
      int'(packed_count) == $countones(
      packed_map
  ))
  else $error("count %0d, the map holds %0d cells", packed_count, $countones(packed_map));

  // Chains that disagree leave the record's count and length apart, so the buffer cuts and flags it
  `MT_ANTECEDENT(mt_threshold_sel_checker, a_disagreement_shows, clk, !rst_n || !reset_seen,
                 tok_valid[HEADER_POS] && int'(packed_count) != $countones(packed_map))
  a_disagreement_shows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[HEADER_POS] && int'(packed_count) != $countones(
      packed_map
  ) |=> !length_agrees)
  else $error("count and map disagree, yet the record's count and length agree");

  // The cell count of the automatic mode choice is the count chain's, like the length
  `MT_ANTECEDENT(mt_threshold_sel_checker, a_cells_from_count_chain, clk, !rst_n || !reset_seen,
                 tok_valid[HEADER_POS])
  a_cells_from_count_chain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[HEADER_POS] |=> record_cells == $past(
      packed_count
  ))
  else $error("record cells %0d, not the count chain's", record_cells);

  `MT_ANTECEDENT(mt_threshold_sel_checker, a_cells_match_length, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS])
  a_cells_match_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[VALID_POS] |->
      int'(record_length) == EMPTY_W + ECODE_W * int'(record_cells))
  else $error("record length %0d is not 69 + 7 x %0d cells", record_length, record_cells);

  // A record that the buffer will take unflagged has its count equal to its map's
  `MT_ANTECEDENT(mt_threshold_sel_checker, a_agreeing_count_is_map, clk, !rst_n || !reset_seen,
                 tok_valid[VALID_POS] && length_agrees)
  a_agreeing_count_is_map :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[VALID_POS] && length_agrees |-> int'(count) == $countones(
      record[MAP_LSB+:CELLS]
  ))
  else
    $error(
        "count %0d agrees with the length, the map holds %0d cells",
        count,
        $countones(
            record[MAP_LSB+:CELLS]
        )
    );

endmodule

bind mt_threshold_sel mt_threshold_sel_checker u_mt_threshold_sel_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .tok_valid    (tok_valid),
    .record       (record),
    .record_length(record_length),
    .record_cells (record_cells),
    .packed_count (packed_count_reg),
    .packed_map   (packed_map_reg)
);
