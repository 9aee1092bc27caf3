// Invariants of the payload buffer: bound, row pointers, row writes, order, truncation flag,
// record length, one drain and one append a token, and the whole records of the automatic modes
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_payload_buffer_checker #(
    parameter int MAX_LINKS  = 13,
    parameter int BUF_DEPTH  = 12,
    parameter int PAYLOAD_W  = 407,
    parameter int OCC_W      = 13,
    parameter int ROW_ADDR_W = 7,
    parameter int ROWS       = 78,
    parameter int INDEX_W    = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic [                                  `MT_L:0] tok_valid,
    input logic [                           `MT_MODE_W-1:0] cfg_buf_mode,
    input logic [                            `MT_CAP_W-1:0] cfg_buf_payload_cap,
    input logic [                       `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    input logic [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    input logic [                          `MT_START_W-1:0] record_length,
    input logic [                      `MT_REC_COUNT_W-1:0] record_cells,
    input logic [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] cut_record,
    input logic [                            PAYLOAD_W-1:0] buf_payload,
    input logic [                        `MT_POINTER_W-1:0] buf_pointer,
    input logic                                             buf_trunc,
    input logic                                             buf_record,
    input logic                                             buf_record_cut,
    input logic [                                OCC_W-1:0] occupancy,
    input logic [                            `MT_CAP_W-1:0] take,
    input logic [                                OCC_W-1:0] keep,
    input logic                                             normal,
    input logic                                             append,
    input logic [                      `MT_REC_COUNT_W-1:0] cut,
    input logic                                             cut_short,
    input logic [                          `MT_START_W-1:0] cut_length,
    input logic                                             write_en,
    input logic                                             write_slot,
    input logic                                             write_row_mismatch,
    input logic                                             upset,
    input logic [                                      2:0] append_rows,
    input logic [                           ROW_ADDR_W-1:0] head_row,
    input logic [                           ROW_ADDR_W-1:0] tail_row,
    input logic [                           ROW_ADDR_W-1:0] append_row,
    input logic [                           ROW_ADDR_W-1:0] read_row,
    input logic [                           ROW_ADDR_W-1:0] write_row,
    input logic                                             bounds_push,
    input logic [                            BUF_DEPTH-1:0] bounds_valid,
    input logic [                              INDEX_W-1:0] bounds_push_index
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
  localparam int EMPTY_W = `MT_REC_EMPTY_W;
  localparam int RECORD_W = EMPTY_W + CELLS * ECODE_W;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int POINTER_W = `MT_POINTER_W;
  localparam int TRUNC_BIT = CNUM_W + COUNT_W;
  localparam int LINK_BIT = TRUNC_BIT + 1;
  localparam int STROBE_BIT = TRUNC_BIT + 2;
  localparam int MAP_LSB = TRUNC_BIT + 3;
  localparam int DECIDE_POS = `MT_TP_BUFFER;
  localparam int DRAIN_POS = `MT_TP_PAYLOAD - 1;
  localparam int OUT_POS = `MT_TP_PAYLOAD;
  localparam int ADVANCE_POS = `MT_TP_PAYLOAD;
  localparam int LEAVE_POS = `MT_TP_PAYLOAD + 2;
  localparam int TAIL_COPY_POS = `MT_TP_BUFFER - 11;
  localparam int MERGE_POS = `MT_TP_BUFFER - 7;
  localparam logic [POINTER_W-1:0] POINTER_NONE = `MT_POINTER_NONE;

  // Row pointers inside the RAM from the first edge after reset on
  a_head_row_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(head_row) < ROWS)
  else $error("head row %0d of %0d rows", head_row, ROWS);

  a_tail_row_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(tail_row) < ROWS)
  else $error("tail row %0d of %0d rows", tail_row, ROWS);

  a_append_row_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(append_row) < ROWS)
  else $error("append row %0d of %0d rows", append_row, ROWS);

  a_read_row_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(read_row) < ROWS)
  else $error("read row %0d of %0d rows", read_row, ROWS);

  a_write_row_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(write_row) < ROWS)
  else $error("write row %0d of %0d rows", write_row, ROWS);

  // Both pointers step from the last row to row 0
  c_read_row_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(read_row) == ROWS - 1 && !tok_valid[TAIL_COPY_POS] ##1 read_row == '0);
  c_write_row_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(write_row) == ROWS - 1 && !tok_valid[MERGE_POS] ##1 write_row == '0);

  // Row writes of record n-1 land on the rows that follow append_row, one a write slot, even after a
  // flip in one copy of the write row, and a copy that disagrees is reported
  logic [ROW_ADDR_W-1:0] expected_write_row;

  always_ff @(posedge clk) begin
    if (tok_valid[MERGE_POS]) begin
      expected_write_row <= append_row;
    end else if (write_slot) begin
      expected_write_row <= int'(expected_write_row) >= ROWS - 1 ? '0 : expected_write_row + 1'b1;
    end
  end

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_write_row_follows_append, clk, !rst_n || !reset_seen,
                 write_en)
  a_write_row_follows_append :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_en |-> write_row == expected_write_row)
  else
    $error("row written at %0d where the append pointer gives %0d", write_row, expected_write_row);

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_write_row_upset_reported, clk, !rst_n || !reset_seen,
                 write_row_mismatch)
  a_write_row_upset_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_row_mismatch |-> upset)
  else $error("write row copies disagree without an upset reported");

  // Occupancy never above BUF_DEPTH x P once the record is in
  `MT_ANTECEDENT(mt_payload_buffer_checker, a_occupancy_bound, clk, !rst_n || !reset_seen,
                 tok_valid[ADVANCE_POS+1] && cfg_buf_mode == `MT_MODE_THRESHOLD)
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[ADVANCE_POS + 1] && cfg_buf_mode == `MT_MODE_THRESHOLD |->
      int'(occupancy) <= BUF_DEPTH * int'(cfg_buf_payload_cap))
  else $error("occupancy %0d above BUF_DEPTH x P", occupancy);

  // The record taken whole: the smallest of its map count, its count and the cells its length
  // gives, at most 48. Without an upset in the selector all three agree and this is the count.
  int whole;

  always_comb begin
    whole = int'(record[TRUNC_BIT-1:CNUM_W]);
    if ($countones(record[MAP_LSB+:CELLS]) < whole) begin
      whole = $countones(record[MAP_LSB+:CELLS]);
    end
    if (int'(record_length) < EMPTY_W) begin
      whole = 0;
    end else if ((int'(record_length) - EMPTY_W) / ECODE_W < whole) begin
      whole = (int'(record_length) - EMPTY_W) / ECODE_W;
    end
    if (whole > CELLS) begin
      whole = CELLS;
    end
  end

  // A record is never appended longer than its map, its count, its length or 48 cells allow
  `MT_ANTECEDENT(mt_payload_buffer_checker, a_cut_within_record, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && append)
  a_cut_within_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && append |-> int'(cut) <= whole)
  else $error("%0d cells appended from a record of %0d", cut, whole);

  // A record is cut only with its own flag and the frame's flag set
  `MT_ANTECEDENT(mt_payload_buffer_checker, a_cut_has_flags, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && append && int'(cut) != whole)
  a_cut_has_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && append && int'(cut) != whole |-> cut_short && buf_trunc)
  else $error("record cut without the truncation flags");

  // A record whose count disagrees with its map count or its length is cut to the smallest and
  // flagged
  logic disagree;

  assign disagree = int'(record[TRUNC_BIT-1:CNUM_W]) != $countones(
      record[MAP_LSB+:CELLS]
  ) || int'(record_length) != EMPTY_W + ECODE_W * int'(record[TRUNC_BIT-1:CNUM_W]);

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_disagreement_flagged, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && append && disagree)
  a_disagreement_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && append && disagree |-> cut_short && buf_trunc)
  else $error("count and map disagree without both truncation flags");

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_flag_means_cut, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && append && cut_short)
  a_flag_means_cut :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && append && cut_short |-> int'(cut) < whole || disagree)
  else $error("record flagged as cut but kept whole");

  // A record that leaves for the rows unflagged has exactly as many cells as its map
  `MT_ANTECEDENT(mt_payload_buffer_checker, a_unflagged_count_is_map, clk, !rst_n || !reset_seen,
                 tok_valid[LEAVE_POS] && append && !cut_record[TRUNC_BIT])
  a_unflagged_count_is_map :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[LEAVE_POS] && append && !cut_record[TRUNC_BIT] |->
      int'(cut_record[TRUNC_BIT-1:CNUM_W]) == $countones(
      cut_record[MAP_LSB+:CELLS]
  ))
  else
    $error(
        "record leaves unflagged with count %0d and %0d cells in its map",
        cut_record[TRUNC_BIT-1:CNUM_W],
        $countones(
            cut_record[MAP_LSB+:CELLS]
        )
    );

  // Payload stays inside the bits taken, and the pointer points inside them. The automatic modes
  // take nothing, and their payload is the crossing's own record (below).
  logic auto_mode;
  logic drain_auto;

  assign auto_mode = cfg_buf_mode == `MT_MODE_AUTO || cfg_buf_mode == `MT_MODE_AUTO_B;

  always_ff @(posedge clk) begin
    if (tok_valid[DRAIN_POS]) begin
      drain_auto <= auto_mode;
    end
  end

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_payload_within_take, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && !drain_auto)
  a_payload_within_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && !drain_auto |-> (buf_payload >> take) == '0)
  else $error("payload bits above the bits taken");

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_pointer_within_take, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS])
  a_pointer_within_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] |-> buf_pointer == POINTER_NONE || buf_pointer < take)
  else $error("record pointer outside the bits taken");

  // The boundary ring never overwrites a start that no frame has taken
  `MT_ANTECEDENT(mt_payload_buffer_checker, a_bounds_no_overflow, clk, !rst_n || !reset_seen,
                 bounds_push)
  a_bounds_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bounds_push |-> !bounds_valid[bounds_push_index])
  else $error("record boundary list overflow");

  // One drain and at most one append a token, and exactly the rows each append owes are written
  int drains;
  int appends;
  int writes;
  bit started;
  bit written_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drains  <= 0;
      appends <= 0;
      started <= 1'b0;
    end else if (tok_valid[DECIDE_POS]) begin
      if (started) begin
        a_one_drain :
        assert (drains == 1)
        else $error("%0d drains between two tokens", drains);
        a_one_append :
        assert (appends <= 1)
        else $error("%0d appends between two tokens", appends);
      end
      started <= 1'b1;
      drains  <= 0;
      appends <= 0;
    end else begin
      drains  <= drains + int'(tok_valid[DRAIN_POS]);
      appends <= appends + int'(tok_valid[ADVANCE_POS] && append);
    end
  end

  // Rows of record n-1 are written at positions 52 to 58 of token n
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes       <= 0;
      written_once <= 1'b0;
    end else if (tok_valid[DRAIN_POS]) begin
      if (written_once) begin
        a_rows_written :
        assert (writes == int'(append_rows))
        else $error("%0d rows written, %0d owed", writes, append_rows);
      end
      written_once <= 1'b1;
      writes       <= 0;
    end else begin
      writes <= writes + int'(write_en);
    end
  end

  // Order: record starts leave in the order the records came in, each carrying its crossing number
  longint                 written;
  longint                 taken;
  longint                 start_queue      [$];
  logic   [   CNUM_W-1:0] cnum_queue       [$];
  logic   [POINTER_W-1:0] pointer_expected;
  logic   [   CNUM_W-1:0] cnum_expected;
  bit                     cnum_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      written = 0;
      taken   = 0;
      start_queue.delete();
      cnum_queue.delete();
    end else begin
      if (tok_valid[DRAIN_POS]) begin
        if (!normal) begin
          taken = written;
          start_queue.delete();
          cnum_queue.delete();
        end
        pointer_expected = POINTER_NONE;
        cnum_checked     = 1'b0;
        while (start_queue.size() > 0 && start_queue[0] < taken + longint'(take)) begin
          if (pointer_expected == POINTER_NONE) begin
            pointer_expected = POINTER_W'(start_queue[0] - taken);
            cnum_expected    = cnum_queue[0];
            cnum_checked     = start_queue[0] + CNUM_W <= taken + longint'(take);
          end
          void'(start_queue.pop_front());
          void'(cnum_queue.pop_front());
        end
        taken = taken + longint'(take);
      end
      if (tok_valid[ADVANCE_POS] && append) begin
        start_queue.push_back(written);
        cnum_queue.push_back(record[CNUM_W-1:0]);
        written = written + longint'(cut_length);
      end
    end
  end

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_order_pointer, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS])
  a_order_pointer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] |-> buf_pointer == pointer_expected)
  else $error("record pointer %h, the next record start is at %h", buf_pointer, pointer_expected);

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_order_crossing, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && cnum_checked)
  a_order_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && cnum_checked |-> buf_payload[buf_pointer+:CNUM_W] == cnum_expected)
  else
    $error(
        "record out of order: crossing %0d where %0d was next",
        buf_payload[buf_pointer+:CNUM_W],
        cnum_expected
    );

  // Automatic modes
  //
  // Nothing is queued, and frame n carries record n itself, chosen when its cell count (from the
  // selector's count chain) is at most AUTO_MAX_CELLS. A record whose map count, count field and
  // length do not all agree, or one longer than P, leaves as its header alone with its own
  // truncation bit set. The record and the settings are taken at the drain position, one cycle
  // before the outputs.
  int                     map_cells;
  logic                   record_chosen;
  logic                   record_bad;
  logic [  PAYLOAD_W-1:0] whole_payload;
  logic [  PAYLOAD_W-1:0] header_payload;
  logic                   drain_chosen;
  logic                   drain_bad;
  logic [`MT_START_W-1:0] drain_length;
  logic [  PAYLOAD_W-1:0] drain_whole;
  logic [  PAYLOAD_W-1:0] drain_header;

  assign map_cells = $countones(record[MAP_LSB+:CELLS]);
  assign record_chosen = auto_mode && record_cells <= cfg_buf_auto_max_cells;
  assign record_bad = int'(record_length) != EMPTY_W + ECODE_W * int'(record[TRUNC_BIT-1:CNUM_W]) ||
      int'(record[TRUNC_BIT-1:CNUM_W]) != map_cells || record_length > cfg_buf_payload_cap;

  always_comb begin
    whole_payload = '0;
    for (int index = 0; index < PAYLOAD_W && index < RECORD_W; index++) begin
      whole_payload[index] = index < int'(record_length) ? record[index] : 1'b0;
    end
    header_payload             = '0;
    header_payload[CNUM_W-1:0] = record[CNUM_W-1:0];
    header_payload[TRUNC_BIT]  = 1'b1;
    header_payload[LINK_BIT]   = record[LINK_BIT];
    header_payload[STROBE_BIT] = record[STROBE_BIT];
  end

  always_ff @(posedge clk) begin
    if (tok_valid[DRAIN_POS]) begin
      drain_chosen <= record_chosen;
      drain_bad    <= record_bad;
      drain_length <= record_length;
      drain_whole  <= whole_payload;
      drain_header <= header_payload;
    end
  end

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_auto_queues_nothing, clk, !rst_n || !reset_seen,
                 tok_valid[ADVANCE_POS+1] && auto_mode)
  a_auto_queues_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[ADVANCE_POS + 1] && auto_mode |-> occupancy == '0)
  else $error("%0d bits queued in mode %0d", occupancy, cfg_buf_mode);

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_record_only_chosen, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && buf_record)
  a_record_only_chosen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && buf_record |-> drain_chosen)
  else $error("record frame outside the automatic modes or above AUTO_MAX_CELLS");

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_record_when_chosen, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && drain_chosen)
  a_record_when_chosen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && drain_chosen |-> buf_record)
  else $error("record of no more than AUTO_MAX_CELLS cells not chosen");

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_record_zero_above_length, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && drain_auto && !drain_bad)
  a_record_zero_above_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && drain_auto && !drain_bad |-> (buf_payload >> drain_length) == '0)
  else $error("record payload not zero from its length %0d up", drain_length);

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_record_whole, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && drain_auto && !drain_bad)
  a_record_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && drain_auto && !drain_bad |-> buf_payload == drain_whole &&
      !buf_record_cut)
  else $error("record payload not the crossing's whole record, or flagged as cut");

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_bad_record_header, clk, !rst_n || !reset_seen,
                 tok_valid[OUT_POS] && drain_auto && drain_bad)
  a_bad_record_header :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && drain_auto && drain_bad |-> buf_payload == drain_header &&
      buf_record_cut)
  else $error("record with a map, count or length that disagree, or over P, not cut to its header");

  `MT_ANTECEDENT(mt_payload_buffer_checker, a_written_matches_occupancy, clk,
                 !rst_n || !reset_seen, tok_valid[ADVANCE_POS+1])
  a_written_matches_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[ADVANCE_POS + 1] |-> longint'(occupancy) == written - taken)
  else $error("occupancy %0d, stream holds %0d bits", occupancy, written - taken);

endmodule

bind mt_payload_buffer mt_payload_buffer_checker #(
    .MAX_LINKS (MAX_LINKS),
    .BUF_DEPTH (BUF_DEPTH),
    .PAYLOAD_W (PAYLOAD_W),
    .OCC_W     (OCC_W),
    .ROW_ADDR_W(ROW_ADDR_W),
    .ROWS      (ROWS),
    .INDEX_W   ($clog2(BUF_DEPTH))
) u_mt_payload_buffer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .tok_valid             (tok_valid),
    .cfg_buf_mode          (cfg_buf_mode),
    .cfg_buf_payload_cap   (cfg_buf_payload_cap),
    .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
    .record                (record),
    .record_length         (record_length),
    .record_cells          (record_cells),
    .cut_record            (cut_record),
    .buf_payload           (buf_payload),
    .buf_pointer           (buf_pointer),
    .buf_trunc             (buf_trunc),
    .buf_record            (buf_record),
    .buf_record_cut        (buf_record_cut),
    .occupancy             (occupancy),
    .take                  (take),
    .keep                  (keep),
    .normal                (normal),
    .append                (append),
    .cut                   (cut),
    .cut_short             (cut_short),
    .cut_length            (cut_length),
    .write_en              (write_en),
    .write_slot            (write_slot),
    .write_row_mismatch    (write_row_upset),
    .upset                 (upset),
    .append_rows           (append_rows),
    .head_row              (head_row),
    .tail_row              (tail_row),
    .append_row            (append_row),
    .read_row              (read_row_reg),
    .write_row             (write_row),
    .bounds_push           (u_bounds.push),
    .bounds_valid          (u_bounds.entry_valid),
    .bounds_push_index     (u_bounds.push_index)
);
