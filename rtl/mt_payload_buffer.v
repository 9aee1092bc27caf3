// Elastic payload buffer of the threshold-sum mode: the records form one bit stream held in 64-bit
// RAM rows, with the partly filled tail row in a register. At position 58 we decide how many bits
// frame n takes and how much room record n gets, while mt_record_check counts the map of record n,
// at 59 the frame's payload, pointer and flag are registered, and at 60 the pointers move. The
// frame's bits are fetched ahead, at positions 48 to 57: the rows queued before record n-1 come from
// the RAM (or the tail row register) through a funnel shifter, and record n-1 itself is shifted
// straight in beside them while its rows are written, so a frame never waits for a write. In the
// automatic modes nothing is queued: record n goes whole into frame n's payload at 59, or the frame
// takes the latents, by one registered choice.

`include "mt_defs.vh"

module mt_payload_buffer #(
    parameter MAX_LINKS = 13,
    parameter BUF_DEPTH = 12,
    // Widest payload: the frame less the record pointer for the stream, or less the mode and flags
    // fields for a whole record, within the record and the 9-bit capacity field
    parameter PAYLOAD_W = `MT_BUF_PAYLOAD_W(MAX_LINKS)
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 47 to 61 are used
    input  wire [                                  `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                           `MT_MODE_W-1:0] cfg_buf_mode,
    input  wire [                            `MT_CAP_W-1:0] cfg_buf_payload_cap,
    input  wire [                       `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    input  wire                                             buf_discard,
    input  wire                                             pack_train,
    input  wire                                             frame_training,
    input  wire [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    input  wire [                          `MT_START_W-1:0] record_length,
    input  wire [                      `MT_REC_COUNT_W-1:0] record_cells,
    output wire [                            PAYLOAD_W-1:0] buf_payload,
    output wire [                        `MT_POINTER_W-1:0] buf_pointer,
    output wire                                             buf_trunc,
    output wire                                             buf_record,
    output wire                                             buf_record_cut,
    output wire                                             upset
);

  localparam CELLS = `MT_CELLS;
  localparam ECODE_W = `MT_ECODE_W;
  localparam COUNT_W = `MT_REC_COUNT_W;
  localparam LENGTH_W = `MT_START_W;
  localparam CAP_W = `MT_CAP_W;
  localparam EMPTY_W = `MT_REC_EMPTY_W;
  localparam POINTER_W = `MT_POINTER_W;
  localparam CODES_W = CELLS * ECODE_W;
  localparam RECORD_W = EMPTY_W + CODES_W;
  localparam STREAM_W = `MT_STREAM_PAYLOAD_W(MAX_LINKS);
  localparam WHOLE_W = PAYLOAD_W < RECORD_W ? PAYLOAD_W : RECORD_W;

  localparam CAP_MAX = (1 << CAP_W) - 1;

  // RAM rows and the fetch window
  localparam ROW_W = 64;
  localparam OFF_W = 6;
  localparam RAM_BITS = BUF_DEPTH * MAX_LINKS * `MT_LINK_W;
  localparam ROWS = (RAM_BITS + ROW_W - 1) / ROW_W;
  localparam ROW_ADDR_W = $clog2(ROWS);
  localparam SEGMENTS = (STREAM_W + ROW_W - 1) / ROW_W;
  localparam READS = SEGMENTS + 1;
  localparam WINDOW_W = SEGMENTS * ROW_W;
  localparam RECORD_IN_WINDOW = RECORD_W < WINDOW_W ? RECORD_W : WINDOW_W;
  localparam APPEND_ROWS = (ROW_W - 1 + RECORD_W + ROW_W - 1) / ROW_W;
  localparam APPEND_W = APPEND_ROWS * ROW_W;
  localparam ROWS_W = 3;

  // Stream sizes: occupancy and free space reach BUF_DEPTH x 511 at most
  localparam OCC_W = $clog2(BUF_DEPTH * CAP_MAX + 1);
  localparam TAKE_W = CAP_W;
  localparam [ROW_ADDR_W:0] ROWS_WRAP = ROWS[ROW_ADDR_W:0];
  localparam [ROW_ADDR_W-1:0] ROW_LAST = ROWS_WRAP[ROW_ADDR_W-1:0] - 1'b1;
  // Widest pointer step: a full capacity from the last bit of a row
  localparam STEP_MAX = (CAP_MAX + ROW_W - 1) / ROW_W;
  localparam BUF_DEPTH_WIDE = BUF_DEPTH + 1;
  localparam [OCC_W:0] BUF_DEPTH_PLUS_ONE = BUF_DEPTH_WIDE[OCC_W:0];

  // Token positions
  localparam POS_TAIL_COPY = `MT_TP_BUFFER - 11;
  localparam POS_READ = POS_TAIL_COPY + 1;
  localparam POS_SHIFT = POS_READ + 1;
  localparam POS_MERGE = POS_SHIFT + 2;
  localparam POS_WRITE = POS_MERGE + 1;
  localparam POS_WINDOW = `MT_TP_BUFFER - 1;
  localparam POS_DECIDE = `MT_TP_BUFFER;
  localparam POS_DRAIN = `MT_TP_PAYLOAD - 1;
  localparam POS_ADVANCE = `MT_TP_PAYLOAD;
  localparam POS_CUT = POS_ADVANCE + 1;

  // One row on, back to row 0 from the last row or from any value past it
  function [ROW_ADDR_W-1:0] row_next;
    input [ROW_ADDR_W-1:0] row;
    begin
      if (row >= ROW_LAST) begin
        row_next = {ROW_ADDR_W{1'b0}};
      end else begin
        row_next = row + 1'b1;
      end
    end
  endfunction

  // A step of up to ROWS rows from a row in range; one subtraction wraps it
  function [ROW_ADDR_W-1:0] row_plus;
    input [ROW_ADDR_W-1:0] row;
    input [ROWS_W:0] step;
    reg [ROW_ADDR_W+1:0] sum;
    begin
      sum = {2'b00, row} + {{(ROW_ADDR_W + 1 - ROWS_W) {1'b0}}, step};
      if (sum >= {1'b0, ROWS_WRAP}) begin
        row_plus = sum[ROW_ADDR_W-1:0] - ROWS_WRAP[ROW_ADDR_W-1:0];
      end else begin
        row_plus = sum[ROW_ADDR_W-1:0];
      end
    end
  endfunction

  generate
    if (ROWS < STEP_MAX) begin : g_few_rows
      $error("mt_payload_buffer: %0d RAM rows, fewer than a pointer step of %0d", ROWS, STEP_MAX);
    end
  endgenerate

  // Bits below a count
  function [WINDOW_W-1:0] below;
    input [OCC_W-1:0] count;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WINDOW_W; bit_index = bit_index + 1) begin
        below[bit_index] = bit_index < count;
      end
    end
  endfunction

  // Triplicated state
  wire    [ROW_ADDR_W-1:0] head_row;
  wire    [     OFF_W-1:0] head_off;
  wire    [ROW_ADDR_W-1:0] tail_row;
  wire    [     OFF_W-1:0] tail_off;
  wire    [ROW_ADDR_W-1:0] append_row;
  wire    [     OFF_W-1:0] append_off;
  wire    [    ROWS_W-1:0] append_rows;
  wire    [     OCC_W-1:0] occupancy;
  wire                     discard_seen;
  wire                     pending_trunc;
  wire    [    TAKE_W-1:0] take;
  wire    [     OCC_W-1:0] keep;
  wire    [     OCC_W-1:0] free;
  wire                     normal;
  wire                     append;
  wire                     frame_flag;
  wire    [   COUNT_W-1:0] cut;
  wire                     cut_short;

  // Window fetch
  //
  // Read i at POS_READ + i takes row head_row + i. The row that held the tail before record n-1
  // came in is not in the RAM yet, so it comes from a copy of the tail register taken at
  // POS_TAIL_COPY, before record n-1 is merged into it. The fetch steps its own copy of the read
  // pointer, taken at the same time, to keep the triplicated pointer off the wide fanout; an upset in
  // the copy spoils one frame only, and a copy knocked past the last row steps back to row 0. The
  // old tail row number is read live, because the previous token loads it in this very cycle when
  // tokens are one slot apart.
  reg     [     ROW_W-1:0] tail_reg;
  reg     [     ROW_W-1:0] tail_copy_reg;
  reg                      read_tail_reg;
  reg     [     ROW_W-1:0] previous_row_reg;
  reg     [  WINDOW_W-1:0] segment_reg;
  reg                      read_en;
  reg     [ROW_ADDR_W-1:0] read_row_reg;
  reg     [     OFF_W-1:0] read_off_reg;
  wire                     read_tail;
  reg                      fetch_data;
  reg                      fetch_segment;
  wire    [     ROW_W-1:0] ram_rd_data;
  wire    [     ROW_W-1:0] fetched_row;
  wire    [   2*ROW_W-1:0] funnel_in;
  wire    [     ROW_W-1:0] funnel_out;
  integer                  read_index;

  always @(*) begin
    read_en       = 1'b0;
    fetch_data    = 1'b0;
    fetch_segment = 1'b0;
    for (read_index = 0; read_index < READS; read_index = read_index + 1) begin
      if (tok_valid[POS_READ+read_index]) begin
        read_en = 1'b1;
      end
      if (tok_valid[POS_READ+1+read_index]) begin
        fetch_data = 1'b1;
      end
      if (read_index > 0 && tok_valid[POS_READ+1+read_index]) begin
        fetch_segment = 1'b1;
      end
    end
  end

  assign read_tail = read_row_reg == append_row;

  always @(posedge clk) begin
    if (tok_valid[POS_TAIL_COPY]) begin
      tail_copy_reg <= tail_reg;
      read_off_reg  <= head_off;
    end
    if (read_en) begin
      read_tail_reg <= read_tail;
    end
  end

  // Read row
  always @(posedge clk) begin
    if (!rst_n) begin
      read_row_reg <= {ROW_ADDR_W{1'b0}};
    end else if (tok_valid[POS_TAIL_COPY]) begin
      read_row_reg <= head_row;
    end else if (read_en) begin
      read_row_reg <= row_next(read_row_reg);
    end
  end

  assign fetched_row = read_tail_reg ? tail_copy_reg : ram_rd_data;
  assign funnel_in   = {fetched_row, previous_row_reg};
  assign funnel_out  = funnel_in[{1'b0, read_off_reg}+:ROW_W];

  always @(posedge clk) begin
    if (fetch_data) begin
      previous_row_reg <= fetched_row;
    end
    if (fetch_segment) begin
      segment_reg <= {funnel_out, segment_reg[WINDOW_W-1:ROW_W]};
    end
  end

  // Record n-1 into the window
  //
  // Its first bit lands at the number of bits queued ahead of it (keep), which is at most
  // BUF_DEPTH x P, so anything from WINDOW_W up simply falls off.
  wire [RECORD_W-1:0] cut_record;
  reg  [WINDOW_W-1:0] window_coarse_reg;
  reg  [WINDOW_W-1:0] window_middle_reg;
  reg  [WINDOW_W-1:0] window_record_reg;
  reg  [WINDOW_W-1:0] keep_mask_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the last segment reaches past the widest payload
  reg  [WINDOW_W-1:0] window_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WINDOW_W-1:0] record_in_window;
  wire                keep_beyond;

  assign record_in_window = {
    {(WINDOW_W - RECORD_IN_WINDOW) {1'b0}}, cut_record[RECORD_IN_WINDOW-1:0]
  };
  assign keep_beyond = keep >= WINDOW_W[OCC_W-1:0];

  always @(posedge clk) begin
    if (tok_valid[POS_SHIFT]) begin
      keep_mask_reg     <= below(keep);
      window_coarse_reg <= keep_beyond ? {WINDOW_W{1'b0}} : record_in_window << {keep[8:6], 6'b0};
    end
    if (tok_valid[POS_SHIFT+1]) begin
      window_middle_reg <= window_coarse_reg << {keep[5:3], 3'b0};
    end
    if (tok_valid[POS_SHIFT+2]) begin
      window_record_reg <= window_middle_reg << keep[2:0];
    end
    if (tok_valid[POS_WINDOW]) begin
      window_reg <= (segment_reg & keep_mask_reg) | window_record_reg;
    end
  end

  // Record n-1 into the rows
  reg  [APPEND_W-1:0] append_coarse_reg;
  reg                 write_slot;
  reg  [APPEND_W-1:0] append_fine_reg;
  reg  [APPEND_W-1:0] append_row_reg;
  wire [APPEND_W-1:0] append_merged;
  wire [   ROW_W-1:0] tail_mask;
  wire [   ROW_W-1:0] first_row;

  // The bits below append_off belong to record n-2 and come from the tail row only. A flip in the
  // shift registers must not reach them, so we select rather than OR.
  assign tail_mask     = ~({ROW_W{1'b1}} << append_off);
  assign first_row     = (append_fine_reg[ROW_W-1:0] & ~tail_mask) | (tail_reg & tail_mask);
  assign append_merged = {append_fine_reg[APPEND_W-1:ROW_W], first_row};

  always @(posedge clk) begin
    if (tok_valid[POS_SHIFT]) begin
      append_coarse_reg <= {{(APPEND_W - RECORD_W) {1'b0}}, cut_record} << {append_off[5:3], 3'b0};
    end
    if (tok_valid[POS_SHIFT+1]) begin
      append_fine_reg <= append_coarse_reg << append_off[2:0];
    end
    if (tok_valid[POS_MERGE] && append) begin
      append_row_reg <= append_merged;
      tail_reg       <= append_merged[append_rows*ROW_W+:ROW_W];
    end else if (write_slot) begin
      append_row_reg <= {{ROW_W{1'b0}}, append_row_reg[APPEND_W-1:ROW_W]};
    end
  end

  // Row writes, one a cycle, from the bottom of the row buffer
  //
  // The write row is stepped in a triplicated register of its own, loaded from append_row at
  // POS_MERGE, to keep the triplicated append pointer off the RAM's address fanout. A plain copy
  // is not enough: a flip there sends the rest of record n-1 onto rows of older queued records, and
  // a write dropped on a detected flip still loses the bits of record n-2 in the first row.
  reg                      write_en;
  wire    [ROW_ADDR_W-1:0] write_row;
  wire    [ROW_ADDR_W-1:0] write_row_next;
  wire                     write_row_upset;
  wire    [     ROW_W-1:0] write_data;
  integer                  write_index;

  always @(*) begin
    write_en   = 1'b0;
    write_slot = 1'b0;
    for (write_index = 0; write_index < APPEND_ROWS - 1; write_index = write_index + 1) begin
      if (tok_valid[POS_WRITE+write_index]) begin
        write_slot = 1'b1;
        write_en   = append && (write_index < append_rows);
      end
    end
  end

  assign write_data     = append_row_reg[ROW_W-1:0];
  assign write_row_next = tok_valid[POS_MERGE] ? append_row : row_next(write_row);

  mt_tmr_reg #(
      .WIDTH      (ROW_ADDR_W),
      .RESET_VALUE({ROW_ADDR_W{1'b0}})
  ) u_write_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_MERGE] | write_slot),
      .d       (write_row_next),
      .q       (write_row),
      .mismatch(write_row_upset)
  );

  mt_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wr_en  (write_en),
      .s_wr_addr(write_row),
      .s_wr_data(write_data),
      .s_rd_en  (read_en),
      .s_rd_addr(read_row_reg),
      .m_rd_data(ram_rd_data)
  );

  // Decision at POS_DECIDE
  //
  // Normal operation takes min(O, P) and leaves O' for the free space BUF_DEPTH x P - O'. A
  // discard, an output link reset, a training frame or another mode takes nothing and empties the
  // queue first. We look at pack_train as well as frame_training because with a training count of
  // zero the reset makes no training frame but still empties the queue.
  //
  // The arithmetic on P works on a copy of P registered every cycle, because the port arrives late
  // and too much logic follows it. The copy lags by one cycle, so it differs from P only at the
  // decision of a commit that changes P. Such a commit either discards the queue or enters the mode
  // with the queue empty, and both outcomes take nothing, keep nothing and read only BUF_DEPTH x P,
  // which is still taken from the port. An empty queue counts as under P for the same reason.
  wire              mode_threshold;
  wire              normal_next;
  wire              append_next;
  wire [ CAP_W-1:0] cap;
  wire [ OCC_W-1:0] cap_wide;
  wire [ OCC_W-1:0] cap_held_wide;
  wire [   OCC_W:0] excess;
  wire [   OCC_W:0] room_after;
  wire              under;
  /* verilator lint_off UNUSEDSIGNAL */  // at or under room whenever it is used
  wire              room_after_spare;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ OCC_W-1:0] room;
  wire [TAKE_W-1:0] take_next;
  wire [ OCC_W-1:0] keep_next;
  wire [ OCC_W-1:0] free_next;
  wire              queue_held;
  wire              frame_flag_next;
  wire              pending_next;
  wire              decide_upset;
  wire              pending_upset;
  wire              discard_upset;
  wire              cap_upset;

  mt_tmr_reg #(
      .WIDTH      (CAP_W),
      .RESET_VALUE({CAP_W{1'b0}})
  ) u_cap (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (cfg_buf_payload_cap),
      .q       (cap),
      .mismatch(cap_upset)
  );

  assign mode_threshold = cfg_buf_mode == `MT_MODE_THRESHOLD;
  assign normal_next = mode_threshold & ~discard_seen & ~pack_train & ~frame_training;
  assign append_next = mode_threshold & ~frame_training;
  assign cap_wide = {{(OCC_W - CAP_W) {1'b0}}, cfg_buf_payload_cap};
  assign cap_held_wide = {{(OCC_W - CAP_W) {1'b0}}, cap};
  assign room = cap_wide * BUF_DEPTH[OCC_W-1:0];
  assign queue_held = |occupancy;

  // Both outcomes of min(O, P) side by side, so the events only steer the last multiplexers
  assign excess = {1'b0, occupancy} - {1'b0, cap_held_wide};
  assign room_after = {1'b0, cap_held_wide} * BUF_DEPTH_PLUS_ONE - {1'b0, occupancy};
  assign under = excess[OCC_W] | ~queue_held;
  assign take_next = !normal_next ? {TAKE_W{1'b0}} : under ? occupancy[TAKE_W-1:0] : cap;
  assign keep_next = (!normal_next || under) ? {OCC_W{1'b0}} : excess[OCC_W-1:0];
  assign free_next = (!normal_next || under) ? room : room_after[OCC_W-1:0];
  assign room_after_spare = room_after[OCC_W];

  // Flag owed to the next data frame
  //
  // Only a discard that drops a record owes the flag. A commit that enters the mode on an output
  // link reset with a training count of zero finds the queue empty, so that frame stays unflagged.
  // A training frame in this mode always owes the flag, because its own record is dropped.
  assign frame_flag_next = ~frame_training &
      (pending_trunc | ((discard_seen | pack_train) & queue_held));
  assign pending_next = frame_training &
      (pending_trunc | ((discard_seen | pack_train) & queue_held) | mode_threshold);

  mt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_discard_seen (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (buf_discard),
      .q       (discard_seen),
      .mismatch(discard_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_pending_trunc (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_DECIDE]),
      .d       (pending_next),
      .q       (pending_trunc),
      .mismatch(pending_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (TAKE_W + 2 * OCC_W + 3),
      .RESET_VALUE({(TAKE_W + 2 * OCC_W + 3) {1'b0}})
  ) u_decision (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_DECIDE]),
      .d       ({take_next, keep_next, free_next, normal_next, append_next, frame_flag_next}),
      .q       ({take, keep, free, normal, append, frame_flag}),
      .mismatch(decide_upset)
  );

  // Drain at POS_DRAIN: how much of record n fits, frame outputs, read pointer
  wire                  short_next;
  wire [   COUNT_W-1:0] cut_next;
  wire [OFF_W+ROWS_W:0] head_sum;
  wire [ROW_ADDR_W-1:0] head_row_next;
  wire [     OFF_W-1:0] head_off_next;
  wire [ POINTER_W-1:0] pointer_next;
  wire                  cut_upset;
  wire                  head_upset;
  wire                  bounds_upset;

  assign head_sum = {{(OFF_W + ROWS_W + 1 - TAKE_W) {1'b0}}, take} +
      {{(ROWS_W + 1) {1'b0}}, head_off};
  assign head_off_next = normal ? head_sum[OFF_W-1:0] : tail_off;
  assign head_row_next = normal ? row_plus(head_row, head_sum[OFF_W+ROWS_W:OFF_W]) : tail_row;

  mt_record_bounds #(
      .DEPTH   (BUF_DEPTH),
      .OFFSET_W(OCC_W),
      .TAKE_W  (TAKE_W)
  ) u_bounds (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain      (tok_valid[POS_DRAIN]),
      .clear      (~normal),
      .take       (take),
      .push       (tok_valid[POS_ADVANCE] & append),
      .push_offset(keep),
      .pointer    (pointer_next),
      .upset      (bounds_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (COUNT_W + 1),
      .RESET_VALUE({(COUNT_W + 1) {1'b0}})
  ) u_cut (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_DRAIN]),
      .d       ({cut_next, short_next}),
      .q       ({cut, cut_short}),
      .mismatch(cut_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (ROW_ADDR_W + OFF_W),
      .RESET_VALUE({(ROW_ADDR_W + OFF_W) {1'b0}})
  ) u_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_DRAIN]),
      .d       ({head_row_next, head_off_next}),
      .q       ({head_row, head_off}),
      .mismatch(head_upset)
  );

  // Record n checked, its cells kept and the whole record of the automatic modes
  wire               auto_mode;
  wire               choose_record;
  wire               record_bad;
  wire [WHOLE_W-1:0] auto_payload;

  assign auto_mode = (cfg_buf_mode == `MT_MODE_AUTO) | (cfg_buf_mode == `MT_MODE_AUTO_B);

  mt_record_check #(
      .OCC_W  (OCC_W),
      .WHOLE_W(WHOLE_W)
  ) u_check (
      .clk                   (clk),
      .count_en              (tok_valid[POS_DECIDE]),
      .record                (record),
      .record_length         (record_length),
      .record_cells          (record_cells),
      .free                  (free),
      .cfg_buf_payload_cap   (cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .cut_next              (cut_next),
      .short_next            (short_next),
      .choose_record         (choose_record),
      .record_bad            (record_bad),
      .auto_payload          (auto_payload)
  );

  // Frame outputs, held from MT_TP_PAYLOAD for the slot
  reg     [PAYLOAD_W-1:0] payload_reg;
  reg     [POINTER_W-1:0] pointer_reg;
  reg                     trunc_reg;
  reg                     record_reg;
  reg                     record_cut_reg;
  reg     [ STREAM_W-1:0] take_mask;
  integer                 mask_index;

  always @(*) begin
    for (mask_index = 0; mask_index < STREAM_W; mask_index = mask_index + 1) begin
      take_mask[mask_index] = mask_index < take;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[POS_DRAIN]) begin
      payload_reg <= {PAYLOAD_W{1'b0}};
      if (auto_mode) begin
        payload_reg[WHOLE_W-1:0] <= auto_payload;
      end else begin
        payload_reg[STREAM_W-1:0] <= window_reg[STREAM_W-1:0] & take_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg    <= `MT_POINTER_NONE;
      trunc_reg      <= 1'b0;
      record_reg     <= 1'b0;
      record_cut_reg <= 1'b0;
    end else if (tok_valid[POS_DRAIN]) begin
      pointer_reg    <= pointer_next;
      trunc_reg      <= frame_flag | (append & short_next);
      record_reg     <= auto_mode & choose_record;
      record_cut_reg <= record_bad;
    end
  end

  assign buf_payload    = payload_reg;
  assign buf_pointer    = pointer_reg;
  assign buf_trunc      = trunc_reg;
  assign buf_record     = record_reg;
  assign buf_record_cut = record_cut_reg;

  // Advance at POS_ADVANCE: occupancy, write pointer, rows owed to the RAM
  wire [  LENGTH_W-1:0] cut_length;
  wire [  LENGTH_W-1:0] tail_sum;
  wire [     OCC_W-1:0] occupancy_next;
  wire [ROW_ADDR_W-1:0] tail_row_next;
  wire [     OFF_W-1:0] tail_off_next;
  wire [    ROWS_W-1:0] append_rows_next;
  wire                  occupancy_upset;
  wire                  tail_upset;
  wire                  append_upset;

  assign cut_length = EMPTY_W[LENGTH_W-1:0] + {cut, 3'b000} - {3'b000, cut};
  assign tail_sum = cut_length + {{(LENGTH_W - OFF_W) {1'b0}}, tail_off};
  assign append_rows_next = append ? tail_sum[OFF_W+ROWS_W-1:OFF_W] : {ROWS_W{1'b0}};
  assign tail_off_next = append ? tail_sum[OFF_W-1:0] : tail_off;
  assign tail_row_next = row_plus(tail_row, {1'b0, append_rows_next});
  assign occupancy_next = append ? keep + {{(OCC_W - LENGTH_W) {1'b0}}, cut_length} : {OCC_W{1'b0}};

  mt_tmr_reg #(
      .WIDTH      (OCC_W),
      .RESET_VALUE({OCC_W{1'b0}})
  ) u_occupancy (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_ADVANCE]),
      .d       (occupancy_next),
      .q       (occupancy),
      .mismatch(occupancy_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (ROW_ADDR_W + OFF_W),
      .RESET_VALUE({(ROW_ADDR_W + OFF_W) {1'b0}})
  ) u_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_ADVANCE]),
      .d       ({tail_row_next, tail_off_next}),
      .q       ({tail_row, tail_off}),
      .mismatch(tail_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (ROW_ADDR_W + OFF_W + ROWS_W),
      .RESET_VALUE({(ROW_ADDR_W + OFF_W + ROWS_W) {1'b0}})
  ) u_append (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_ADVANCE]),
      .d       ({tail_row, tail_off, append_rows_next}),
      .q       ({append_row, append_off, append_rows}),
      .mismatch(append_upset)
  );

  // Record n cut to its room
  mt_record_cut u_record_cut (
      .clk         (clk),
      .rank_low_en (tok_valid[POS_DRAIN]),
      .rank_high_en(tok_valid[POS_ADVANCE]),
      .cut_en      (tok_valid[POS_CUT]),
      .record      (record),
      .cut         (cut),
      .cut_short   (cut_short),
      .cut_record  (cut_record)
  );

  assign upset = discard_upset | cap_upset | pending_upset | decide_upset | cut_upset |
      head_upset | bounds_upset | occupancy_upset | tail_upset | append_upset | write_row_upset;

endmodule
