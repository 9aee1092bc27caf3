// Payload buffer at small size: row pointers inside the RAM, occupancy bound, records cut only
// with both flags, a record whose length disagrees with its count flagged, and in the automatic
// modes each frame's own record whole, or cut to its header, with nothing queued
`include "mt_defs.vh"

module payload_buffer_harness #(
    parameter int MAX_LINKS = 4,
    parameter int BUF_DEPTH = 4,
    parameter bit ROWS_ONLY = 1'b0,
    // 1: the record choice and the whole records of the automatic modes alone, with any record
    // length and count, for an unbounded proof
    parameter bit WHOLE_ONLY = 1'b0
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
    input logic [                          `MT_START_W-1:0] next_length_flip,
    input logic [                       `MT_REC_COUNT_W-1:0] next_cells
);

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int RECORD_W = `MT_REC_EMPTY_W + `MT_CELLS * `MT_ECODE_W;
  localparam int LENGTH_W = `MT_START_W;
  localparam int DECIDE_POS = `MT_TP_BUFFER;
  localparam int RECORD_POS = `MT_TP_RECORD;
  localparam int HEADER_POS = `MT_TP_RECORD_HEADER;
  localparam int OUT_POS = `MT_TP_PAYLOAD;
  localparam int STREAM_W = `MT_STREAM_PAYLOAD_W(MAX_LINKS);
  localparam int WHOLE_W = `MT_WHOLE_PAYLOAD_W(MAX_LINKS);
  localparam int PAYLOAD_W = `MT_BUF_PAYLOAD_W(MAX_LINKS);
  localparam int EMPTY_W = `MT_REC_EMPTY_W;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int TRUNC_BIT = CNUM_W + COUNT_W;
  localparam int MAP_LSB = TRUNC_BIT + 3;
  localparam int DRAIN_POS = `MT_TP_PAYLOAD - 1;
  localparam int ROWS = (BUF_DEPTH * MAX_LINKS * `MT_LINK_W + 63) / 64;
  localparam int ROW_ADDR_W = $clog2(ROWS);

  // The row proof is only worth its name where the address has codes past the last row
  if (ROWS_ONLY && ROWS == (1 << ROW_ADDR_W)) begin : g_power_of_two
    $error("payload_buffer_harness: %0d rows fill the address, pick other sizes", ROWS);
  end

  // Token line with starts at least one slot apart
  logic [L:0] tok_valid;
  logic [L:1] line;
  logic [4:0] since_start;

  assign tok_valid = {line, token_start};

  always @(posedge clk) begin
    if (!rst_n) begin
      line <= '0;
      since_start <= 5'(SLOT);
    end else begin
      line <= tok_valid[L-1:0];
      if (token_start) begin
        since_start <= 5'd1;
      end else if (since_start != 5'(SLOT)) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  // Record presented from position RECORD_POS, its length from its cell count, with at most one
  // bit of the length flipped as an upset in the selector would. The row proof keeps the length
  // whole, and the whole record proof lets it take any value. The cell count of the automatic
  // choice is free. As from the selector, the crossing number and error bits follow a cycle later
  // at HEADER_POS.
  logic [RECORD_W-1:0] record;
  logic [RECORD_W-1:0] record_body;
  logic [  CNUM_W-1:0] record_crossing;
  logic [1:0] record_errors;
  logic [COUNT_W-1:0] record_count;
  logic [LENGTH_W-1:0] record_length;
  logic [LENGTH_W-1:0] length_flip;
  logic [COUNT_W-1:0] record_cells;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_body <= '0;
      record_crossing <= '0;
      record_errors <= '0;
      length_flip <= '0;
      record_cells <= '0;
    end else begin
      if (tok_valid[RECORD_POS-1]) begin
        record_body <= next_record;
        length_flip <= ROWS_ONLY ? '0 : next_length_flip;
        record_cells <= next_cells;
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
  assign record_length = LENGTH_W'(`MT_REC_EMPTY_W + `MT_ECODE_W * record_count) ^ length_flip;

  logic [PAYLOAD_W-1:0] buf_payload;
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
      .record_cells       (record_cells),
      .buf_payload        (buf_payload),
      .buf_pointer        (buf_pointer),
      .buf_trunc          (buf_trunc),
      .buf_record         (buf_record),
      .buf_record_cut     (buf_record_cut),
      .upset              (upset)
  );

  // Settings held from reset on, a capacity the configuration check accepts: P at most the frame
  // less the record pointer for the stream, or less the mode and flags fields in the automatic
  // modes
  localparam int SETTINGS_W = `MT_MODE_W + `MT_CAP_W + `MT_AUTO_MAX_W;

  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_before;
  logic started;
  logic auto_mode;

  assign settings = {cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells};
  assign auto_mode = cfg_buf_mode == `MT_MODE_AUTO || cfg_buf_mode == `MT_MODE_AUTO_B;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    settings_before <= settings;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (settings == settings_before);
    end
    if (token_start) begin
      assume (since_start == 5'(SLOT));
    end
    if (!WHOLE_ONLY) begin
      assume (next_record[CNUM_W+:COUNT_W] <= `MT_CELLS);
      assume ((next_length_flip & (next_length_flip - 1'b1)) == '0);
    end
    assume (cfg_buf_payload_cap >= `MT_REC_EMPTY_W);
    assume (cfg_buf_payload_cap <= (auto_mode ? WHOLE_W : STREAM_W));
  end

  // Automatic modes: the frame's own record from payload bit 0 and zeros above its length, or,
  // when its map count, count field and length do not all agree or it is longer than P, its header
  // alone with no cells and its own truncation bit. The choice is the record when its cell count
  // is at most the limit. Outside these modes, and from reset to the first frame, no record is
  // chosen.
  logic                 whole_ok;
  logic [PAYLOAD_W-1:0] whole_payload;
  logic [PAYLOAD_W-1:0] expect_payload;
  logic                 expect_record;
  logic                 expect_cut;
  logic                 frame_auto;

  assign whole_ok = record_length == LENGTH_W'(EMPTY_W + ECODE_W * record_count) &&
      int'(record_count) == $countones(record[MAP_LSB+:`MT_CELLS]) &&
      record_length <= cfg_buf_payload_cap;

  always @(*) begin
    whole_payload = '0;
    if (whole_ok) begin
      for (int index = 0; index < PAYLOAD_W; index++) begin
        if (index < RECORD_W && index < int'(record_length)) begin
          whole_payload[index] = record[index];
        end
      end
    end else begin
      whole_payload[CNUM_W-1:0] = record[CNUM_W-1:0];
      whole_payload[TRUNC_BIT] = 1'b1;
      whole_payload[TRUNC_BIT+2:TRUNC_BIT+1] = record[TRUNC_BIT+2:TRUNC_BIT+1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_record <= 1'b0;
      expect_cut <= 1'b0;
      frame_auto <= 1'b0;
    end else if (tok_valid[DRAIN_POS]) begin
      expect_payload <= whole_payload;
      expect_record <= auto_mode && record_cells <= cfg_buf_auto_max_cells;
      expect_cut <= !whole_ok;
      frame_auto <= auto_mode;
    end
  end

  always @(posedge clk) begin
    if (WHOLE_ONLY && started && rst_n) begin
      assert (buf_record == expect_record);
      assert (buf_record_cut == expect_cut);
      if (tok_valid[OUT_POS] && frame_auto) begin
        assert (buf_payload == expect_payload);
      end

      // Nothing is queued and no flag is owed, so no frame is flagged
      if (auto_mode) begin
        assert (u_buffer.occupancy == '0);
        assert (!u_buffer.append && !u_buffer.frame_flag && !u_buffer.pending_trunc);
        assert (!buf_trunc);
      end
    end
  end

  // Rows of the RAM ports and the pointers they come from, in reset as well
  always @(*) begin
    if (started && !WHOLE_ONLY) begin
      assert (int'(u_buffer.head_row) < ROWS);
      assert (int'(u_buffer.tail_row) < ROWS);
      assert (int'(u_buffer.append_row) < ROWS);
      assert (int'(u_buffer.read_row_reg) < ROWS);
      assert (int'(u_buffer.write_row) < ROWS);
    end
  end

  // The unbounded row proof leaves these out, because PDR does not close them
  always @(posedge clk) begin
    if (!ROWS_ONLY && !WHOLE_ONLY && started && rst_n) begin
      if (tok_valid[OUT_POS+1] && cfg_buf_mode == `MT_MODE_THRESHOLD) begin
        assert (u_buffer.occupancy <= BUF_DEPTH * cfg_buf_payload_cap);
      end
      if (tok_valid[OUT_POS] && u_buffer.append && u_buffer.cut != record_count) begin
        assert (u_buffer.cut_short && buf_trunc);
      end
      if (tok_valid[OUT_POS] && u_buffer.append && length_flip != '0) begin
        assert (u_buffer.cut_short && buf_trunc);
      end
      if (tok_valid[OUT_POS] && u_buffer.append) begin
        assert (u_buffer.cut <= record_count);
      end
    end
  end

endmodule
