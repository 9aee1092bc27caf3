// Snapshot buffer. Once armed, we write every crossing of the chosen source (the captured input
// words at positions 1 to 7 of the token, or the output frame from four cycles after its strobe)
// into the entry at the ring pointer, one row a cycle, and decide the trigger when the entry's
// last row goes in. The run state is voted, the rows are not. Software reads the rows back over
// the window one byte at a time once the run is over.
`include "mt_defs.vh"

module mt_snapshot #(
    parameter MAX_LINKS = 13
) (
    input  wire                               clk,
    input  wire                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 0 to 7 are used here
    input  wire [                    `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                               tok_crossing_reset,
    input  wire [             `MT_CNUM_W-1:0] cnum_next,
    input  wire [           `MT_IN_LINKS-1:0] link_error,
    input  wire [`MT_IN_LINKS*`MT_LINK_W-1:0] captured_word,
    input  wire                               captured_valid,
    input  wire [           `MT_IN_LINKS-1:0] captured_parity_fail,
    input  wire [           `MT_IN_LINKS-1:0] captured_predict_fail,
    input  wire [   MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    input  wire                               m_link_strobe,
    input  wire                               frame_training,
    input  wire [     `MT_FRAME_COUNTERS-1:0] frame_event,
    input  wire [             `MT_CNUM_W-1:0] frame_crossing,
    input  wire                               cfg_snapshot_source,
    input  wire [ `MT_SNAPSHOT_TRIGGER_W-1:0] cfg_snapshot_trigger,
    input  wire [    `MT_SNAPSHOT_POST_W-1:0] cfg_snapshot_post,
    input  wire [             `MT_CNUM_W-1:0] cfg_snapshot_crossing,
    input  wire                               snapshot_arm,
    input  wire                               snapshot_trigger,
    input  wire                               snapshot_stop,
    input  wire                               snapshot_win_read,
    input  wire [                       10:0] snapshot_win_addr,
    output wire [                        7:0] snapshot_win_rdata,
    output wire [                        4:0] snapshot_status,
    output wire [   `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_trigger_entry,
    output wire [   `MT_SNAPSHOT_VALID_W-1:0] snapshot_valid,
    output wire [   `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_next,
    output wire [             `MT_CNUM_W-1:0] snapshot_trigger_crossing,
    output wire                               snapshot_upset
);

  localparam LINKS = `MT_IN_LINKS;
  localparam WORD_W = `MT_LINK_W;
  localparam CNUM_W = `MT_CNUM_W;
  localparam ROW_W = 64;
  localparam DEPTH = `MT_SNAPSHOT_ROWS;
  localparam ROW_ADDR_W = `MT_SNAPSHOT_ROW_ADDR_W;
  localparam ENTRY_W = `MT_SNAPSHOT_ENTRY_W;
  localparam ENTRY_ROWS = `MT_SNAPSHOT_ENTRY_ROWS;
  localparam ROW_INDEX_W = ROW_ADDR_W - ENTRY_W;
  localparam META_ROW = `MT_SNAPSHOT_META_ROW;
  localparam POST_W = `MT_SNAPSHOT_POST_W;
  localparam VALID_W = `MT_SNAPSHOT_VALID_W;
  localparam [VALID_W-1:0] VALID_FULL = `MT_SNAPSHOT_DEPTH;
  localparam [VALID_W-1:0] VALID_ALL_BUT_ONE = `MT_SNAPSHOT_DEPTH - 1;
  localparam TRIGGER_W = `MT_SNAPSHOT_TRIGGER_W;
  localparam EVENTS = `MT_FRAME_COUNTERS;
  localparam BYTE_W = 8;
  localparam BYTE_INDEX_W = 7;
  localparam LANE_W = 3;
  localparam STATUS_W = 5;

  // Row schedule
  localparam INPUT_FIRST = `MT_TP_SNAP_INPUT_FIRST;
  localparam INPUT_END = `MT_TP_SNAP_INPUT_END;
  localparam INPUT_DATA_ROWS = LINKS * WORD_W / ROW_W;
  localparam OUTPUT_FIRST = `MT_SNAP_OUTPUT_FIRST;
  localparam OUTPUT_END = `MT_SNAP_OUTPUT_END;
  localparam OUTPUT_DATA_ROWS = META_ROW;
  localparam FRAME_W = MAX_LINKS * WORD_W;
  localparam PADDED_FRAME_W = OUTPUT_DATA_ROWS * ROW_W;
  localparam FRAME_BYTES = FRAME_W / BYTE_W;
  localparam [6:0] FRAME_BYTE_END = FRAME_BYTES[6:0];

  // The input trigger is decided in the cycle before the entry ends, once the link errors of the
  // token are out; the output trigger with the frame's flags at S + 4.
  localparam INPUT_DECIDE = INPUT_END - 1;
  localparam OUTPUT_DECIDE = OUTPUT_FIRST;

  // Crossing bytes and the flags byte of row 7
  localparam CNUM_BYTES_W = 2 * BYTE_W;

  // Voted state
  wire                 armed;
  wire                 triggered;
  wire                 done;
  wire                 read_refused;
  wire                 arm_refused;
  wire                 pending;
  wire                 capturing;
  wire [  ENTRY_W-1:0] pointer;
  wire [  VALID_W-1:0] valid_count;
  wire [  ENTRY_W-1:0] trigger_entry;
  wire [   POST_W-1:0] post_left;
  wire [   CNUM_W-1:0] trigger_crossing;
  wire                 run_source;
  wire [TRIGGER_W-1:0] run_trigger;
  wire [   POST_W-1:0] run_post;
  wire [   CNUM_W-1:0] run_crossing;
  wire [ OUTPUT_END:1] frame_age;

  reg                  armed_next;
  reg                  triggered_next;
  reg                  done_next;
  reg                  read_refused_next;
  reg                  arm_refused_next;
  reg                  pending_next;
  reg                  capturing_next;
  reg  [  ENTRY_W-1:0] pointer_next;
  reg  [  VALID_W-1:0] valid_count_next;
  reg  [  ENTRY_W-1:0] trigger_entry_next;
  reg  [   POST_W-1:0] post_left_next;
  reg  [   CNUM_W-1:0] trigger_crossing_next;
  reg                  run_source_next;
  reg  [TRIGGER_W-1:0] run_trigger_next;
  reg  [   POST_W-1:0] run_post_next;
  reg  [   CNUM_W-1:0] run_crossing_next;
  wire [ OUTPUT_END:1] frame_age_next;

  // Frame age after the strobe, bit k high in cycle S + k
  assign frame_age_next = {frame_age[OUTPUT_END-1:1], m_link_strobe};

  // Rows of this cycle, one-hot
  wire [ENTRY_ROWS-1:0] input_rows;
  wire [ENTRY_ROWS-1:0] output_rows;
  wire [ENTRY_ROWS-1:0] row_cycle;
  wire                  row_any;
  wire                  entry_first;
  wire                  entry_last;

  genvar row;
  generate
    for (row = 0; row < ENTRY_ROWS; row = row + 1) begin : g_row_cycle
      if (row < INPUT_DATA_ROWS) begin : g_input_data
        assign input_rows[row] = tok_valid[INPUT_FIRST+row];
      end else if (row == META_ROW) begin : g_input_meta
        assign input_rows[row] = tok_valid[INPUT_END];
      end else begin : g_input_spare
        assign input_rows[row] = 1'b0;
      end
      assign output_rows[row] = frame_age[OUTPUT_FIRST+row];
    end
  endgenerate

  assign row_cycle = run_source ? output_rows : input_rows;
  assign row_any = |row_cycle;
  assign entry_first = row_cycle[0];
  assign entry_last = row_cycle[META_ROW];

  // Write enable: the first row opens an entry while armed, the others need it open
  wire write_en;
  wire entry_end;

  assign write_en  = (entry_first & armed) | (row_any & !entry_first & capturing);
  assign entry_end = entry_last & capturing;

  // Input crossing number, taken as the token starts
  reg [CNUM_W-1:0] input_crossing_reg;

  always @(posedge clk) begin
    if (tok_valid[0]) begin
      input_crossing_reg <= tok_crossing_reset ? {CNUM_W{1'b0}} : cnum_next;
    end
  end

  // Training flag and frame flags, held for the output entry
  reg              train_pending_reg;
  reg              train_frame_reg;
  reg [EVENTS-1:0] frame_flags_reg;

  always @(posedge clk) begin
    if (tok_valid[`MT_TP_PACK]) begin
      train_pending_reg <= frame_training;
    end
  end

  always @(posedge clk) begin
    if (m_link_strobe) begin
      train_frame_reg <= train_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (frame_age[OUTPUT_DECIDE]) begin
      frame_flags_reg <= frame_event;
    end
  end

  // Trigger kinds of the entry, one cycle or more before its end
  wire input_hit;
  wire output_hit;
  wire decide;
  reg  hit_reg;

  assign input_hit = (run_trigger[`MT_TRIGGER_CROSSING] & (input_crossing_reg == run_crossing)) |
      (run_trigger[`MT_TRIGGER_LINK] & (|link_error));
  assign output_hit = (run_trigger[`MT_TRIGGER_CROSSING] & (frame_crossing == run_crossing)) |
      (|(run_trigger[TRIGGER_W-1:`MT_TRIGGER_FLAG_FIRST] & frame_event));
  assign decide = run_source ? frame_age[OUTPUT_DECIDE] : tok_valid[INPUT_DECIDE];

  always @(posedge clk) begin
    if (decide) begin
      hit_reg <= run_source ? output_hit : input_hit;
    end
  end

  // Row data
  wire    [  PADDED_FRAME_W-1:0] padded_frame;
  wire    [ENTRY_ROWS*ROW_W-1:0] input_data;
  wire    [ENTRY_ROWS*ROW_W-1:0] output_data;
  wire    [    CNUM_BYTES_W-1:0] input_cnum_bytes;
  wire    [    CNUM_BYTES_W-1:0] output_cnum_bytes;
  wire    [          BYTE_W-1:0] output_flags_byte;
  reg     [           ROW_W-1:0] write_data;
  reg     [     ROW_INDEX_W-1:0] write_row;
  integer                        pick;

  assign padded_frame = {{(PADDED_FRAME_W - FRAME_W) {1'b0}}, m_link_data};
  assign input_cnum_bytes = {{(CNUM_BYTES_W - CNUM_W) {1'b0}}, input_crossing_reg};
  assign output_cnum_bytes = {{(CNUM_BYTES_W - CNUM_W) {1'b0}}, frame_crossing};
  assign output_flags_byte = {{(BYTE_W - EVENTS - 1) {1'b0}}, frame_flags_reg, train_frame_reg};

  generate
    for (row = 0; row < ENTRY_ROWS; row = row + 1) begin : g_row_data
      if (row < INPUT_DATA_ROWS) begin : g_input_words
        assign input_data[row*ROW_W+:ROW_W] = captured_word[row*ROW_W+:ROW_W];
      end else if (row == META_ROW) begin : g_input_meta
        assign input_data[row*ROW_W+:ROW_W] = {
          {BYTE_W{1'b0}},
          4'b0,
          captured_predict_fail[LINKS-1:BYTE_W],
          captured_predict_fail[BYTE_W-1:0],
          4'b0,
          captured_parity_fail[LINKS-1:BYTE_W],
          captured_parity_fail[BYTE_W-1:0],
          {(BYTE_W - 1) {1'b0}},
          captured_valid,
          input_cnum_bytes
        };
      end else begin : g_input_spare
        assign input_data[row*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      end

      if (row < OUTPUT_DATA_ROWS) begin : g_output_words
        assign output_data[row*ROW_W+:ROW_W] = padded_frame[row*ROW_W+:ROW_W];
      end else begin : g_output_meta
        assign output_data[row*ROW_W+:ROW_W] = {
          {(5 * BYTE_W) {1'b0}}, output_flags_byte, output_cnum_bytes
        };
      end
    end
  endgenerate

  always @(*) begin
    write_data = {ROW_W{1'b0}};
    write_row  = {ROW_INDEX_W{1'b0}};
    for (pick = 0; pick < ENTRY_ROWS; pick = pick + 1) begin
      write_data = write_data | ({ROW_W{row_cycle[pick]}} &
          (run_source ? output_data[pick*ROW_W+:ROW_W] : input_data[pick*ROW_W+:ROW_W]));
      write_row = write_row | ({ROW_INDEX_W{row_cycle[pick]}} & pick[ROW_INDEX_W-1:0]);
    end
  end

  // Window read
  //
  // The read takes the port only while not armed, and rows are written only while armed, so the
  // two never meet. The byte lane and its mask are kept for the cycle after, where the byte is
  // picked from the RAM's output, which holds until the next read.
  wire    [     ENTRY_W-1:0] read_entry;
  wire    [BYTE_INDEX_W-1:0] read_byte;
  wire                       read_take;
  wire    [     ENTRY_W-1:0] read_distance;
  wire                       read_entry_valid;
  reg     [      BYTE_W-1:0] named_bits;
  wire    [      BYTE_W-1:0] read_mask;
  reg     [      BYTE_W-1:0] read_mask_reg;
  reg     [      LANE_W-1:0] read_lane_reg;
  wire    [       ROW_W-1:0] read_row_data;
  reg     [      BYTE_W-1:0] read_lane_byte;
  integer                    lane;

  assign read_entry = snapshot_win_addr[BYTE_INDEX_W+:ENTRY_W];
  assign read_byte = snapshot_win_addr[BYTE_INDEX_W-1:0];
  assign read_take = snapshot_win_read & !armed;

  // Entry e is valid when it is one of the valid_count entries before the pointer
  assign read_distance = pointer - read_entry - 1'b1;
  assign read_entry_valid = {1'b0, read_distance} < valid_count;

  // Bits of the byte that the run's layout names
  always @(*) begin
    named_bits = {BYTE_W{1'b0}};
    if (read_byte < 7'd48) begin
      named_bits = run_source & (read_byte >= FRAME_BYTE_END) ? 8'h00 : 8'hFF;
    end else if (!run_source) begin
      case (read_byte)
        7'd56:   named_bits = 8'hFF;
        7'd57:   named_bits = 8'h0F;
        7'd58:   named_bits = 8'h01;
        7'd59:   named_bits = 8'hFF;
        7'd60:   named_bits = 8'h0F;
        7'd61:   named_bits = 8'hFF;
        7'd62:   named_bits = 8'h0F;
        default: named_bits = 8'h00;
      endcase
    end else begin
      case (read_byte)
        7'd48, 7'd49, 7'd50, 7'd51, 7'd52, 7'd53, 7'd54, 7'd55: begin
          named_bits = read_byte >= FRAME_BYTE_END ? 8'h00 : 8'hFF;
        end
        7'd56:   named_bits = 8'hFF;
        7'd57:   named_bits = 8'h0F;
        7'd58:   named_bits = 8'h3F;
        default: named_bits = 8'h00;
      endcase
    end
  end

  assign read_mask = named_bits & {BYTE_W{read_take & read_entry_valid}};

  always @(posedge clk) begin
    if (!rst_n) begin
      read_mask_reg <= {BYTE_W{1'b0}};
    end else if (snapshot_win_read) begin
      read_mask_reg <= read_mask;
    end
  end

  always @(posedge clk) begin
    if (snapshot_win_read) begin
      read_lane_reg <= read_byte[LANE_W-1:0];
    end
  end

  always @(*) begin
    read_lane_byte = {BYTE_W{1'b0}};
    for (lane = 0; lane < ROW_W / BYTE_W; lane = lane + 1) begin
      read_lane_byte = read_lane_byte |
          ({BYTE_W{read_lane_reg == lane[LANE_W-1:0]}} & read_row_data[lane*BYTE_W+:BYTE_W]);
    end
  end

  assign snapshot_win_rdata = read_lane_byte & read_mask_reg;

  // Snapshot memory
  wire [ROW_ADDR_W-1:0] write_addr;
  wire [ROW_ADDR_W-1:0] read_addr;
  wire [ROW_ADDR_W-1:0] port_addr;

  assign write_addr = {pointer, write_row};
  assign read_addr  = {read_entry, read_byte[LANE_W+ROW_INDEX_W-1:LANE_W]};
  assign port_addr  = write_en ? write_addr : read_addr;

  mt_ram_1rw #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_en     (write_en | read_take),
      .s_we     (write_en),
      .s_addr   (port_addr),
      .s_wr_data(write_data),
      .m_rd_data(read_row_data)
  );

  // Run control
  //
  // In a cycle where an entry ends we first settle the entry, then apply arm, trigger and stop in
  // that order, so a control write sees the run as the entry left it.
  wire              arm_blocked;
  wire [CNUM_W-1:0] entry_crossing;
  wire              entry_hit;

  assign arm_blocked = cfg_snapshot_source ? cfg_snapshot_trigger[`MT_TRIGGER_LINK] :
      |cfg_snapshot_trigger[TRIGGER_W-1:`MT_TRIGGER_FLAG_FIRST];
  assign entry_crossing = run_source ? frame_crossing : input_crossing_reg;
  assign entry_hit = !triggered & (pending | hit_reg);

  always @(*) begin
    armed_next            = armed;
    triggered_next        = triggered;
    done_next             = done;
    read_refused_next     = read_refused;
    arm_refused_next      = arm_refused;
    pending_next          = pending;
    capturing_next        = capturing;
    pointer_next          = pointer;
    valid_count_next      = valid_count;
    trigger_entry_next    = trigger_entry;
    post_left_next        = post_left;
    trigger_crossing_next = trigger_crossing;
    run_source_next       = run_source;
    run_trigger_next      = run_trigger;
    run_post_next         = run_post;
    run_crossing_next     = run_crossing;

    // Entry opened and settled
    if (entry_first & armed) begin
      capturing_next = 1'b1;
    end

    if (entry_end) begin
      capturing_next = 1'b0;
      pointer_next   = pointer + 1'b1;
      if (valid_count != VALID_FULL) begin
        valid_count_next = valid_count + 1'b1;
      end
      if (entry_hit) begin
        triggered_next        = 1'b1;
        pending_next          = 1'b0;
        trigger_entry_next    = pointer;
        trigger_crossing_next = entry_crossing;
        post_left_next        = run_post;
        if (run_post == {POST_W{1'b0}}) begin
          armed_next = 1'b0;
          done_next  = 1'b1;
        end
      end else if (triggered) begin
        post_left_next = post_left - 1'b1;
        if (post_left == {{(POST_W - 1) {1'b0}}, 1'b1}) begin
          armed_next = 1'b0;
          done_next  = 1'b1;
        end
      end
    end

    // Arm
    if (snapshot_arm) begin
      if (arm_blocked) begin
        arm_refused_next = 1'b1;
      end else begin
        armed_next            = 1'b1;
        triggered_next        = 1'b0;
        done_next             = 1'b0;
        read_refused_next     = 1'b0;
        arm_refused_next      = 1'b0;
        pending_next          = 1'b0;
        capturing_next        = 1'b0;
        pointer_next          = {ENTRY_W{1'b0}};
        valid_count_next      = {VALID_W{1'b0}};
        trigger_entry_next    = {ENTRY_W{1'b0}};
        post_left_next        = {POST_W{1'b0}};
        trigger_crossing_next = {CNUM_W{1'b0}};
        run_source_next       = cfg_snapshot_source;
        run_trigger_next      = cfg_snapshot_trigger;
        run_post_next         = cfg_snapshot_post;
        run_crossing_next     = cfg_snapshot_crossing;
      end
    end

    // Manual trigger
    if (snapshot_trigger & armed_next & !triggered_next) begin
      pending_next = 1'b1;
    end

    // Stop. An entry cut short at the pointer of a full ring has already lost rows of the oldest
    // entry, so that one no longer counts.
    if (snapshot_stop & armed_next) begin
      if (capturing_next & (valid_count_next == VALID_FULL)) begin
        valid_count_next = VALID_ALL_BUT_ONE;
      end
      armed_next     = 1'b0;
      done_next      = 1'b1;
      pending_next   = 1'b0;
      capturing_next = 1'b0;
    end

    // Read refused while armed
    if (snapshot_win_read & armed) begin
      read_refused_next = 1'b1;
    end
  end

  // Voted registers
  localparam RUN_STATE_W = 7 + ENTRY_W + VALID_W + ENTRY_W + POST_W;
  localparam SETTINGS_W = 1 + TRIGGER_W + POST_W + CNUM_W;

  wire run_state_mismatch;
  wire trigger_crossing_mismatch;
  wire settings_mismatch;
  wire frame_age_mismatch;

  mt_tmr_reg #(
      .WIDTH(RUN_STATE_W)
  ) u_run_state (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d({
        armed_next,
        triggered_next,
        done_next,
        read_refused_next,
        arm_refused_next,
        pending_next,
        capturing_next,
        pointer_next,
        valid_count_next,
        trigger_entry_next,
        post_left_next
      }),
      .q({
        armed,
        triggered,
        done,
        read_refused,
        arm_refused,
        pending,
        capturing,
        pointer,
        valid_count,
        trigger_entry,
        post_left
      }),
      .mismatch(run_state_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_trigger_crossing (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (trigger_crossing_next),
      .q       (trigger_crossing),
      .mismatch(trigger_crossing_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(SETTINGS_W)
  ) u_settings (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({run_source_next, run_trigger_next, run_post_next, run_crossing_next}),
      .q       ({run_source, run_trigger, run_post, run_crossing}),
      .mismatch(settings_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(OUTPUT_END)
  ) u_frame_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (frame_age_next),
      .q       (frame_age),
      .mismatch(frame_age_mismatch)
  );

  assign snapshot_upset = run_state_mismatch | trigger_crossing_mismatch | settings_mismatch |
      frame_age_mismatch;

  // Status
  wire [STATUS_W-1:0] status;

  assign status[`MT_SNAPSHOT_STATUS_ARMED] = armed;
  assign status[`MT_SNAPSHOT_STATUS_TRIGGERED] = triggered;
  assign status[`MT_SNAPSHOT_STATUS_DONE] = done;
  assign status[`MT_SNAPSHOT_STATUS_READ_REFUSED] = read_refused;
  assign status[`MT_SNAPSHOT_STATUS_ARM_REFUSED] = arm_refused;

  assign snapshot_status = status;
  assign snapshot_trigger_entry = trigger_entry;
  assign snapshot_valid = valid_count;
  assign snapshot_next = pointer;
  assign snapshot_trigger_crossing = trigger_crossing;

endmodule
