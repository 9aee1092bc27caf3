// Payload buffer at small size: a record chosen freely leaves in order, bit by bit, or is cut or
// discarded with the truncation flag
`include "mt_defs.vh"

module payload_buffer_order_harness #(
    parameter int MAX_LINKS  = 4,
    parameter int BUF_DEPTH  = 4,
    // 1: leave out the payload bits and check the queue's bookkeeping alone, with helper
    // invariants for an unbounded proof
    parameter bit QUEUE_ONLY = 1'b0,
    // 1: start without reset from an empty queue at a free stream position, with a token about to
    // drain and tokens exactly one slot apart, so that a short bound fills the queue and reads it
    // back across the end of the RAM
    parameter bit FREE_START = 1'b0
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             token_start,
    input logic [                           `MT_MODE_W-1:0] cfg_buf_mode,
    input logic [                            `MT_CAP_W-1:0] cfg_buf_payload_cap,
    input logic [                        `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    input logic                                             discard,
    input logic                                             output_reset,
    input logic                                             training,
    input logic [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] next_record,
    input logic                                             pick,
    input logic [                          `MT_START_W-1:0] pick_bit,
    input logic [                          `MT_START_W-1:0] zero_bit
);

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int CELLS = `MT_CELLS;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int EMPTY_W = `MT_REC_EMPTY_W;
  localparam int RECORD_W = EMPTY_W + CELLS * ECODE_W;
  localparam int LENGTH_W = `MT_START_W;
  localparam int TRUNC_BIT = CNUM_W + COUNT_W;
  localparam int MAP_LSB = TRUNC_BIT + 3;
  localparam int DECIDE_POS = `MT_TP_BUFFER;
  localparam int RECORD_POS = `MT_TP_RECORD;
  localparam int HEADER_POS = `MT_TP_RECORD_HEADER;
  localparam int OUT_POS = `MT_TP_PAYLOAD;
  localparam int PAYLOAD_W = `MT_STREAM_PAYLOAD_W(MAX_LINKS);
  localparam int BUF_PAYLOAD_W = `MT_BUF_PAYLOAD_W(MAX_LINKS);
  localparam int TAKE_W = `MT_CAP_W;
  localparam int OCC_W = $clog2(BUF_DEPTH * ((1 << `MT_CAP_W) - 1) + 1);
  // The rows hold exactly 2^ADDRESS_W bits at this size
  localparam int ADDRESS_W = $clog2(BUF_DEPTH * MAX_LINKS * `MT_LINK_W);

  // Token line with starts at least one slot apart. The buffer reads no position below
  // FIRST_POS, so tokens enter there, which saves FIRST_POS cycles of depth.
  localparam int FIRST_POS = `MT_TP_BUFFER - 11;

  logic [          L:0] tok_valid;
  logic [L:FIRST_POS+1] line;
  logic [          4:0] since_start;

  assign tok_valid = {line, token_start, {FIRST_POS{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      line <= '0;
      since_start <= 5'(SLOT);
    end else begin
      line <= tok_valid[L-1:FIRST_POS];
      if (token_start) begin
        since_start <= 5'd1;
      end else if (since_start != 5'(SLOT)) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  // Record presented as the selector hands it over: the body (codes, map, count field and its
  // own flag) from RECORD_POS and the crossing number and error bits from HEADER_POS, so that at
  // RECORD_POS the header is still the last record's. The length comes from the cell count.
  logic [RECORD_W-1:0] record;
  logic [RECORD_W-1:0] record_body;
  logic [  CNUM_W-1:0] record_crossing;
  logic [         1:0] record_errors;
  logic [ COUNT_W-1:0] record_count;
  logic [LENGTH_W-1:0] record_length;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_body <= '0;
      record_crossing <= '0;
      record_errors <= '0;
    end else begin
      if (tok_valid[RECORD_POS-1]) begin
        record_body <= next_record;
      end
      if (tok_valid[HEADER_POS-1]) begin
        record_crossing <= next_record[CNUM_W-1:0];
        record_errors <= next_record[TRUNC_BIT+1+:2];
      end
    end
  end

  assign record = {
    record_body[RECORD_W-1:MAP_LSB],
    record_errors,
    record_body[TRUNC_BIT:CNUM_W],
    record_crossing
  };
  assign record_count = record[CNUM_W+:COUNT_W];
  assign record_length = LENGTH_W'(EMPTY_W + ECODE_W * record_count);

  // Map count from the buffer's own register, loaded at MT_TP_BUFFER while the body holds. We
  // take it rather than count the map again, because matching $countones against the carry-save
  // tree kept the solver at the first cut for minutes. payload_buffer_whole checks the count
  // against the map.
  logic [COUNT_W-1:0] map_count;

  assign map_count = u_buffer.u_check.map_count_reg;

  // Events of the token, lined up with the buffer's decision
  logic discard_line;
  logic output_reset_line;
  logic training_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_line <= 1'b0;
      output_reset_line <= 1'b0;
      training_line <= 1'b0;
    end else begin
      if (tok_valid[DECIDE_POS-1]) begin
        discard_line <= discard;
      end
      if (tok_valid[DECIDE_POS]) begin
        output_reset_line <= output_reset;
        training_line <= training;
      end
    end
  end

  logic [BUF_PAYLOAD_W-1:0] buf_payload;
  logic [`MT_POINTER_W-1:0] buf_pointer;
  logic buf_trunc;
  logic buf_record;
  logic buf_record_cut;
  logic upset;

  mt_payload_buffer #(
      .MAX_LINKS(MAX_LINKS),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .tok_valid          (tok_valid),
      .cfg_buf_mode       (cfg_buf_mode),
      .cfg_buf_payload_cap(cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .buf_discard        (tok_valid[DECIDE_POS-1] && discard),
      .pack_train         (tok_valid[DECIDE_POS] && output_reset),
      .frame_training     (tok_valid[DECIDE_POS] && training),
      .record             (record),
      .record_length      (record_length),
      .record_cells       (record_count),
      .buf_payload        (buf_payload),
      .buf_pointer        (buf_pointer),
      .buf_trunc          (buf_trunc),
      .buf_record         (buf_record),
      .buf_record_cut     (buf_record_cut),
      .upset              (upset)
  );

  // Reference queue: its length and the RAM positions of its first bit and of the next bit to come.
  // The queue stays under BUF_DEPTH x P, less than the RAM holds, so positions are taken modulo
  // the RAM.
  logic [    OCC_W-1:0] queued;
  logic [ADDRESS_W-1:0] head;
  logic [ADDRESS_W-1:0] tail;
  logic [    OCC_W-1:0] cap_wide;
  logic [    OCC_W-1:0] take;
  logic [    OCC_W-1:0] left;
  logic [    OCC_W-1:0] room;
  logic                 threshold;
  logic                 normal;
  logic                 append;
  logic                 under;
  logic                 cut;
  logic                 over_room;
  logic                 disagree;
  logic [  COUNT_W-1:0] wanted_count;
  logic [  COUNT_W-1:0] fit_count;
  logic [    OCC_W-1:0] appended;

  assign threshold = cfg_buf_mode == `MT_MODE_THRESHOLD;
  assign normal = threshold && !discard_line && !output_reset_line && !training_line;
  assign append = threshold && !training_line;
  assign cap_wide = OCC_W'(cfg_buf_payload_cap);
  assign under = queued < cap_wide;
  assign take = !normal ? '0 : under ? queued : cap_wide;
  assign left = normal ? queued - take : '0;

  // BUF_DEPTH x P - O', written as the buffer forms it so that the two share their products
  assign room = (normal && !under) ? cap_wide * OCC_W'(BUF_DEPTH + 1) - queued :
      cap_wide * OCC_W'(BUF_DEPTH);

  // The record keeps the smaller of its map count and its count field (the length here always
  // agrees with the count), and is cut to its room beyond that. A map count that disagrees with
  // the count field cuts and flags the record even when it fits.
  assign disagree = map_count != record_count;
  assign wanted_count = map_count < record_count ? map_count : record_count;
  assign over_room = OCC_W'(EMPTY_W) + OCC_W'(ECODE_W) * OCC_W'(wanted_count) > room;
  assign cut = over_room || disagree;

  // The cell count of a cut record is the buffer's own, and is checked below to be the largest
  // that fits
  assign fit_count = u_buffer.cut;

  assign appended = !append ? '0 : cut ? OCC_W'(EMPTY_W + ECODE_W * fit_count) :
      OCC_W'(record_length);

  // The chosen record: where it starts, how long it is and the value of its chosen bit. It is
  // tracked only while some of it is queued. Stream positions repeat every 2^ADDRESS_W bits, so
  // a record kept after it left would alias a later one once the stream wraps.
  logic                 chosen;
  logic [ADDRESS_W-1:0] chosen_start;
  logic [ADDRESS_W-1:0] chosen_end;
  logic                 chosen_known;
  logic                 chosen_value;
  logic                 pick_known;
  logic                 pick_value;
  logic                 flag_owed;
  logic                 lost;
  logic                 in_queue;
  logic [ADDRESS_W-1:0] pick_place;

  always @(*) begin
    pick_known = 1'b0;
    pick_value = 1'b0;
    if (pick_bit >= MAP_LSB && pick_bit < EMPTY_W) begin
      pick_known = 1'b0;
    end else if (!cut) begin
      pick_known = pick_bit < record_length;
      pick_value = record[pick_bit];
    end else if (pick_bit < CNUM_W || pick_bit == TRUNC_BIT + 1 || pick_bit == TRUNC_BIT + 2) begin
      pick_known = 1'b1;
      pick_value = record[pick_bit];
    end else if (pick_bit < TRUNC_BIT) begin
      pick_known = 1'b1;
      pick_value = fit_count[pick_bit-CNUM_W];
    end else if (pick_bit == TRUNC_BIT) begin
      pick_known = 1'b1;
      pick_value = 1'b1;
    end
  end

  assign lost = !normal && chosen;
  assign pick_place = chosen_start + ADDRESS_W'(pick_bit);

  // The chosen bit has not left yet. Its stream position, taken modulo the RAM, can
  // alias a later record's once the read position has passed it.
  assign in_queue = ADDRESS_W'(pick_place - head) < ADDRESS_W'(chosen_end - head);

  always @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      head <= '0;
      tail <= '0;
      chosen <= 1'b0;
      chosen_start <= '0;
      chosen_end <= '0;
      chosen_known <= 1'b0;
      chosen_value <= 1'b0;
      flag_owed <= 1'b0;
    end else if (tok_valid[OUT_POS]) begin
      queued <= left + appended;
      head   <= normal ? head + ADDRESS_W'(take) : tail;
      tail   <= tail + ADDRESS_W'(appended);
      if (pick && append) begin
        chosen <= 1'b1;
        chosen_start <= tail;
        chosen_end <= tail + ADDRESS_W'(appended);
        chosen_known <= pick_known;
        chosen_value <= pick_value;
      end else if (!normal || OCC_W'(ADDRESS_W'(chosen_end - head)) <= take) begin
        chosen <= 1'b0;
      end
      flag_owed <= training_line && (flag_owed || lost);
    end
  end

  // Settings held from reset on, a capacity the configuration check accepts
  logic [`MT_MODE_W+`MT_CAP_W+`MT_AUTO_MAX_W-1:0] settings;
  logic [`MT_MODE_W+`MT_CAP_W+`MT_AUTO_MAX_W-1:0] settings_before;
  logic [2*`MT_START_W-1:0] bits_before;
  logic started;

  // Free start: where the stream began, and the frames since
  logic [ADDRESS_W-1:0] origin;
  logic [          1:0] frames;

  always @(posedge clk) begin
    origin <= origin;
    if (tok_valid[OUT_POS] && frames != 2'd3) begin
      frames <= frames + 1'b1;
    end
  end

  assign settings = {cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells};

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    settings_before <= settings;
    bits_before <= {pick_bit, zero_bit};
  end

  always @(*) begin
    if (!started && !FREE_START) begin
      assume (!rst_n);
    end
    if (!started && FREE_START) begin
      // One token at the drain, its frame decided on an empty queue, the next due one slot later
      assume (tok_valid == (L + 1)'(1) << (OUT_POS - 1));
      assume (since_start == 5'(OUT_POS - 1 - FIRST_POS));
      assume (record[CNUM_W+:COUNT_W] <= CELLS);
      assume (!record[TRUNC_BIT]);
      assume (queued == '0);
      assume (head == tail);
      assume (origin == head);
      assume (frames == '0);
      assume (!chosen);

      // The buffer at the same place, as the queue proof's invariants tie it to the queue
      assume (u_buffer.occupancy == '0);
      assume ({u_buffer.head_row, u_buffer.head_off} == head);
      assume ({u_buffer.tail_row, u_buffer.tail_off} == tail);
      assume (u_buffer.u_check.map_count_reg == COUNT_W'($countones(record[MAP_LSB+:CELLS])));
      assume (u_buffer.take == '0);
      assume (u_buffer.keep == '0);
      assume (u_buffer.free == room);
      assume (u_buffer.normal == normal && u_buffer.append == append);
      if (flag_owed) begin
        assume (training_line ? u_buffer.pending_trunc : u_buffer.frame_flag);
      end
    end
    if (started) begin
      assume (settings == settings_before);
      assume ({pick_bit, zero_bit} == bits_before);
    end
    if (token_start) begin
      assume (since_start == 5'(SLOT));
    end
    if (FREE_START && since_start == 5'(SLOT)) begin
      assume (token_start);
    end
    assume (next_record[CNUM_W+:COUNT_W] <= CELLS);
    assume (!next_record[TRUNC_BIT]);
    assume (cfg_buf_payload_cap >= EMPTY_W);
    assume (cfg_buf_payload_cap <= PAYLOAD_W);
    assume (zero_bit < PAYLOAD_W);
    if (chosen || !tok_valid[OUT_POS]) begin
      assume (!pick);
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      if (tok_valid[OUT_POS+1] && threshold) begin
        assert (u_buffer.occupancy <= BUF_DEPTH * cfg_buf_payload_cap);
      end
      if (tok_valid[OUT_POS] && u_buffer.append && u_buffer.cut != record_count) begin
        assert (u_buffer.cut_short && buf_trunc);
      end

      // Frame n: the queue's first bits in order, zero above them, and the flag
      if (tok_valid[OUT_POS]) begin
        if (!QUEUE_ONLY && chosen && chosen_known && in_queue && OCC_W'(ADDRESS_W'(pick_place - head)) < take) begin
          assert (buf_payload[pick_place-head] == chosen_value);
        end
        // The automatic modes send the crossing's own record instead, which the buffer's other
        // harness checks
        if (!QUEUE_ONLY && OCC_W'(zero_bit) >= take && cfg_buf_mode != `MT_MODE_AUTO &&
            cfg_buf_mode != `MT_MODE_AUTO_B) begin
          assert (!buf_payload[zero_bit]);
        end
        assert (u_buffer.take == TAKE_W'(take));
        if (append && cut) begin
          assert (buf_trunc);
          assert (u_buffer.cut_short);
          assert (OCC_W'(EMPTY_W) + OCC_W'(ECODE_W) * OCC_W'(fit_count) <= room);
          if (over_room) begin
            assert (OCC_W'(EMPTY_W) + OCC_W'(ECODE_W) * OCC_W'(fit_count + 1'b1) > room);
            assert (fit_count < wanted_count);
          end else begin
            assert (fit_count == wanted_count);
          end
        end
        if (append && !cut) begin
          assert (!u_buffer.cut_short && u_buffer.cut == record_count);
        end
        if (!training_line && (flag_owed || lost)) begin
          assert (buf_trunc);
        end
      end

      // The third frame from a free start reads a bit of the first record across the end of the RAM
      if (FREE_START && tok_valid[OUT_POS] && frames == 2'd2) begin
        cover (chosen && chosen_known && in_queue && OCC_W'(ADDRESS_W'(pick_place - head)) < take &&
               chosen_start == origin && pick_place < head);
      end

      // Helper invariants: the buffer moves occupancy and the write pointer at the frame's
      // edge like the queue, and the read pointer one cycle earlier
      if (QUEUE_ONLY) begin
        assert (u_buffer.occupancy == queued);
        assert ({u_buffer.tail_row, u_buffer.tail_off} == tail);
        if (!tok_valid[OUT_POS]) begin
          assert ({u_buffer.head_row, u_buffer.head_off} == head);
        end
        assert (OCC_W'(ADDRESS_W'(tail - head)) == queued);
        if (threshold) begin
          assert (queued <= cap_wide * OCC_W'(BUF_DEPTH));
        end
        if (tok_valid[OUT_POS-1] || tok_valid[OUT_POS]) begin
          assert (u_buffer.take == TAKE_W'(take));
          assert (u_buffer.normal == normal && u_buffer.append == append);
          assert (u_buffer.keep == left);
        end

        // An owed flag waits in pending_trunc until the next frame's decision takes it
        if (flag_owed && !tok_valid[OUT_POS-1] && !tok_valid[OUT_POS]) begin
          assert (u_buffer.pending_trunc);
        end
        if (flag_owed && (tok_valid[OUT_POS-1] || tok_valid[OUT_POS])) begin
          assert (training_line ? u_buffer.pending_trunc : u_buffer.frame_flag);
        end

        // The chosen record still has bits queued
        if (chosen) begin
          assert (threshold);
          assert (OCC_W'(ADDRESS_W'(chosen_end - head)) != '0);
          assert (OCC_W'(ADDRESS_W'(chosen_end - head)) <= queued);
        end
      end

      // The read and write pointers name the stream positions of the queue's ends in the RAM rows
      if (tok_valid[OUT_POS+1]) begin
        assert ({u_buffer.head_row, u_buffer.head_off} == head);
        assert ({u_buffer.tail_row, u_buffer.tail_off} == tail);
        assert (u_buffer.occupancy == queued);
      end
    end
  end

endmodule
