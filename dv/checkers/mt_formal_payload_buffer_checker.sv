// Payload buffer bound, truncation, order and the whole records of the automatic modes, the twins
// of the buffer's proofs
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_payload_buffer_checker #(
    parameter int BUF_DEPTH = 12,
    parameter int OCC_W     = 13,
    parameter int PAYLOAD_W = 119
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic [                                  `MT_L:0] tok_valid,
    input logic [                           `MT_MODE_W-1:0] cfg_buf_mode,
    input logic [                            `MT_CAP_W-1:0] cfg_buf_payload_cap,
    input logic [                        `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    input logic                                             buf_discard,
    input logic                                             pack_train,
    input logic                                             frame_training,
    input logic [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    input logic [                          `MT_START_W-1:0] record_length,
    input logic [                       `MT_REC_COUNT_W-1:0] record_cells,
    input logic [                            PAYLOAD_W-1:0] buf_payload,
    input logic                                             buf_trunc,
    input logic                                             buf_record,
    input logic                                             buf_record_cut,
    input logic [                                OCC_W-1:0] occupancy,
    input logic                                             append,
    input logic [                      `MT_REC_COUNT_W-1:0] cut,
    input logic                                             cut_short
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
  localparam int DISCARD_POS = `MT_TP_BUFFER - 1;
  localparam int DECIDE_POS = `MT_TP_BUFFER;
  localparam int DRAIN_POS = `MT_TP_PAYLOAD - 1;
  localparam int OUT_POS = `MT_TP_PAYLOAD;

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_occupancy_bound, clk,
                 !rst_n || !reset_seen, tok_valid[OUT_POS+1] && cfg_buf_mode == `MT_MODE_THRESHOLD)
  a_formal_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS+1] && cfg_buf_mode == `MT_MODE_THRESHOLD |->
      int'(occupancy) <= BUF_DEPTH * int'(cfg_buf_payload_cap))
  else $error("occupancy %0d above BUF_DEPTH x P", $sampled(occupancy));

  // The record taken whole: the smallest of its map count, its count and the cells its length
  // gives, at most 48
  int whole;

  always_comb begin
    whole = int'(record[CNUM_W+:COUNT_W]);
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

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_cut_flagged, clk,
                 !rst_n || !reset_seen, tok_valid[OUT_POS] && append && int'(cut) != whole)
  a_formal_cut_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && append && int'(cut) != whole |-> cut_short && buf_trunc)
  else $error("record cut without its flag and the frame flag");

  // Reference queue of the record stream, one bit an entry
  bit                   stream          [$];
  logic                 discard_seen;
  logic                 threshold;
  logic                 normal;
  logic                 training;
  int                   cap;
  logic                 frame_threshold;
  logic                 flag_owed;
  logic                 expect_flag;
  logic [PAYLOAD_W-1:0] expect_payload;

  // A count that disagrees with the map count or the length flags the record whatever the room
  logic                 disagree;

  assign disagree = int'(record[CNUM_W+:COUNT_W]) != $countones(
      record[MAP_LSB+:CELLS]
  ) || int'(record_length) != EMPTY_W + ECODE_W * int'(record[CNUM_W+:COUNT_W]);

  // The record as the stream holds it: its count made to match the cells taken, cut to the cells
  // that fit, with its own flag set when cut or flagged
  function automatic int append_record(input logic [RECORD_W-1:0] full, input int cells,
                                       input int room, input logic flagged);
    int kept;
    int seen;
    int length;
    logic [RECORD_W-1:0] bits;
    kept = (room - EMPTY_W) / ECODE_W;
    if (kept > cells) begin
      kept = cells;
    end
    bits = full;
    bits[CNUM_W+:COUNT_W] = COUNT_W'(kept);
    bits[TRUNC_BIT] = kept < cells || flagged;
    seen = 0;
    for (int address = 0; address < CELLS; address++) begin
      if (bits[MAP_LSB+address]) begin
        seen++;
        if (seen > kept) begin
          bits[MAP_LSB+address] = 1'b0;
        end
      end
    end
    for (int slot = kept; slot < CELLS; slot++) begin
      bits[EMPTY_W+slot*ECODE_W+:ECODE_W] = '0;
    end
    length = EMPTY_W + ECODE_W * kept;
    for (int index = 0; index < length; index++) begin
      stream.push_back(bits[index]);
    end
    return kept < cells || flagged ? 0 : 1;
  endfunction

  always_ff @(posedge clk) begin
    int   take;
    int   room;
    logic lost;
    logic cut_now;
    if (!rst_n) begin
      stream.delete();
      discard_seen <= 1'b0;
      frame_threshold <= 1'b0;
      flag_owed <= 1'b0;
      expect_flag <= 1'b0;
      expect_payload <= '0;
    end else begin
      if (tok_valid[DISCARD_POS]) begin
        discard_seen <= buf_discard;
      end
      if (tok_valid[DECIDE_POS]) begin
        threshold <= cfg_buf_mode == `MT_MODE_THRESHOLD;
        normal <= cfg_buf_mode == `MT_MODE_THRESHOLD && !discard_seen && !pack_train && !frame_training;
        training <= frame_training;
        cap <= int'(cfg_buf_payload_cap);
      end

      // Frame n takes the first min(O, P) bits, or nothing and empties the queue, and record n
      // goes in behind them, cut to the free space
      if (tok_valid[DRAIN_POS]) begin
        frame_threshold <= threshold;
        expect_payload  <= '0;
        take = normal ? (stream.size() < cap ? stream.size() : cap) : 0;
        for (int index = 0; index < take; index++) begin
          expect_payload[index] <= stream.pop_front();
        end
        lost = !normal && stream.size() != 0;
        flag_owed <= training && (flag_owed || lost);
        if (!normal) begin
          stream.delete();
        end
        cut_now = 1'b0;
        if (threshold && !training) begin
          room = BUF_DEPTH * cap - stream.size();
          cut_now = append_record(record, whole, room, disagree) == 0;
        end
        expect_flag <= (!training && (flag_owed || lost)) || cut_now;
      end
    end
  end

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_payload_in_order, clk,
                 !rst_n || !reset_seen, tok_valid[OUT_POS] && frame_threshold)
  a_formal_payload_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && frame_threshold |-> buf_payload == expect_payload)
  else $error("payload %h, queue %h", $sampled(buf_payload), $sampled(expect_payload));

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_loss_flagged, clk,
                 !rst_n || !reset_seen, tok_valid[OUT_POS] && expect_flag)
  a_formal_loss_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[OUT_POS] && expect_flag |-> buf_trunc)
  else $error("queued bits discarded without the truncation flag");

  // Automatic modes: the frame's own record whole, zero above its length, or its header alone with
  // no cells and its own truncation bit when its map count, count field and length do not all
  // agree or it is longer than P. The record is chosen when its cell count is at most the limit,
  // and never outside these modes or before the first frame after reset. Nothing is queued.
  logic                 auto_mode;
  logic                 whole_ok;
  logic [PAYLOAD_W-1:0] whole_payload;
  logic [PAYLOAD_W-1:0] expect_whole;
  logic                 expect_record;
  logic                 expect_cut;
  logic                 frame_auto;
  logic                 decided_auto;

  assign auto_mode = cfg_buf_mode == `MT_MODE_AUTO || cfg_buf_mode == `MT_MODE_AUTO_B;
  assign whole_ok = int'(record_length) == EMPTY_W + ECODE_W * int'(record[CNUM_W+:COUNT_W]) &&
      int'(record[CNUM_W+:COUNT_W]) == $countones(record[MAP_LSB+:CELLS]) &&
      record_length <= cfg_buf_payload_cap;

  always_comb begin
    whole_payload = '0;
    if (whole_ok) begin
      for (int index = 0; index < PAYLOAD_W && index < RECORD_W; index++) begin
        if (index < int'(record_length)) begin
          whole_payload[index] = record[index];
        end
      end
    end else begin
      whole_payload[CNUM_W-1:0] = record[CNUM_W-1:0];
      whole_payload[TRUNC_BIT] = 1'b1;
      whole_payload[TRUNC_BIT+2:TRUNC_BIT+1] = record[TRUNC_BIT+2:TRUNC_BIT+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_record <= 1'b0;
      expect_cut <= 1'b0;
      frame_auto <= 1'b0;
      decided_auto <= 1'b0;
    end else begin
      if (tok_valid[DECIDE_POS]) begin
        decided_auto <= auto_mode;
      end
      if (tok_valid[DRAIN_POS]) begin
        expect_whole <= whole_payload;
        expect_record <= auto_mode && record_cells <= cfg_buf_auto_max_cells;
        expect_cut <= !whole_ok;
        frame_auto <= auto_mode;
      end
    end
  end

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_record_choice, clk,
                 !rst_n || !reset_seen, expect_record)
  a_formal_record_choice :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      buf_record == expect_record && buf_record_cut == expect_cut)
  else $error("record choice %0b and cut %0b, expected %0b and %0b", $sampled(buf_record),
              $sampled(buf_record_cut), $sampled(expect_record), $sampled(expect_cut));

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_whole_record, clk,
                 !rst_n || !reset_seen, tok_valid[OUT_POS] && frame_auto)
  a_formal_whole_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS] && frame_auto |-> buf_payload == expect_whole)
  else $error("whole record payload %h, expected %h", $sampled(buf_payload), $sampled(expect_whole));

  `MT_ANTECEDENT(mt_formal_payload_buffer_checker, a_formal_auto_queue_empty, clk,
                 !rst_n || !reset_seen, tok_valid[OUT_POS+1] && decided_auto)
  a_formal_auto_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[OUT_POS+1] && decided_auto |-> occupancy == '0)
  else $error("occupancy %0d in an automatic mode", $sampled(occupancy));

endmodule

bind mt_payload_buffer mt_formal_payload_buffer_checker #(
    .BUF_DEPTH(BUF_DEPTH),
    .OCC_W    (OCC_W),
    .PAYLOAD_W(PAYLOAD_W)
) u_mt_formal_payload_buffer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tok_valid          (tok_valid),
    .cfg_buf_mode       (cfg_buf_mode),
    .cfg_buf_payload_cap(cfg_buf_payload_cap),
    .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
    .buf_discard        (buf_discard),
    .pack_train         (pack_train),
    .frame_training     (frame_training),
    .record             (record),
    .record_length      (record_length),
    .record_cells       (record_cells),
    .buf_payload        (buf_payload),
    .buf_trunc          (buf_trunc),
    .buf_record         (buf_record),
    .buf_record_cut     (buf_record_cut),
    .occupancy          (occupancy),
    .append             (append),
    .cut                (cut),
    .cut_short          (cut_short)
);
