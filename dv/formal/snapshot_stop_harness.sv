// Snapshot run: the trigger entry, SNAPSHOT_POST entries after it, then no row until the next arm
`include "mt_defs.vh"

module snapshot_stop_harness #(
    parameter int MAX_LINKS = 13
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               token_start,
    input logic [      `MT_L:`MT_SLOT_CYCLES] tok_valid_late,
    input logic                               frame_start,
    input logic                               tok_crossing_reset,
    input logic [             `MT_CNUM_W-1:0] cnum_next,
    input logic [           `MT_IN_LINKS-1:0] link_error,
    input logic [`MT_IN_LINKS*`MT_LINK_W-1:0] captured_word,
    input logic                               captured_valid,
    input logic [           `MT_IN_LINKS-1:0] captured_parity_fail,
    input logic [           `MT_IN_LINKS-1:0] captured_predict_fail,
    input logic [   MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    input logic                               frame_training,
    input logic [     `MT_FRAME_COUNTERS-1:0] frame_event,
    input logic [             `MT_CNUM_W-1:0] frame_crossing,
    input logic                               cfg_snapshot_source,
    input logic [ `MT_SNAPSHOT_TRIGGER_W-1:0] cfg_snapshot_trigger,
    input logic [    `MT_SNAPSHOT_POST_W-1:0] cfg_snapshot_post,
    input logic [             `MT_CNUM_W-1:0] cfg_snapshot_crossing,
    input logic                               snapshot_arm,
    input logic                               snapshot_trigger,
    input logic                               snapshot_stop,
    input logic                               snapshot_win_read,
    input logic [                       10:0] snapshot_win_addr
);

  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int ENTRY_W = `MT_SNAPSHOT_ENTRY_W;
  localparam int POST_W = `MT_SNAPSHOT_POST_W;
  localparam int VALID_W = `MT_SNAPSHOT_VALID_W;
  localparam int ROW_INDEX_W = `MT_SNAPSHOT_ROW_ADDR_W - `MT_SNAPSHOT_ENTRY_W;
  localparam int META_ROW = `MT_SNAPSHOT_META_ROW;
  localparam int INPUT_FIRST = `MT_TP_SNAP_INPUT_FIRST;
  localparam int INPUT_END = `MT_TP_SNAP_INPUT_END;
  localparam int OUTPUT_FIRST = `MT_SNAP_OUTPUT_FIRST;
  localparam int OUTPUT_END = `MT_SNAP_OUTPUT_END;
  localparam int TRIGGER_W = `MT_SNAPSHOT_TRIGGER_W;
  localparam logic [VALID_W-1:0] VALID_FULL = `MT_SNAPSHOT_DEPTH;

  // First cycle in reset, free rst_n after it
  logic started;

  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Token line and frame strobes
  //
  // Tokens start at least 13 cycles apart (interface specification, "Timing at the ports": one
  // strobe in every 13 cycles, a token at each phase 0), and the core reset clears the token line
  // ("Reset"). The counter since the last start gives positions 1 to 12 exactly. Positions from 13
  // on only carry the training flag into the unit, so they stay free. The frame strobe is position
  // L of the token line, so frames obey the same spacing. It is kept apart from the input tokens,
  // which only adds behaviour.
  logic [    3:0] since_token;
  logic [    3:0] since_frame;
  logic [`MT_L:0] tok_valid;
  logic           m_link_strobe;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_token <= 4'(SLOT);
      since_frame <= 4'(SLOT);
    end else begin
      if (token_start) begin
        since_token <= 4'd1;
      end else if (since_token != 4'(SLOT)) begin
        since_token <= since_token + 1'b1;
      end
      if (frame_start) begin
        since_frame <= 4'd1;
      end else if (since_frame != 4'(SLOT)) begin
        since_frame <= since_frame + 1'b1;
      end
    end
  end

  always @(*) begin
    if (since_token != 4'(SLOT)) begin
      assume (!token_start);
    end
    if (since_frame != 4'(SLOT)) begin
      assume (!frame_start);
    end
  end

  always @(*) begin
    tok_valid = '0;
    tok_valid[0] = token_start;
    for (int position = 1; position < SLOT; position++) begin
      tok_valid[position] = since_token == 4'(position);
    end
    tok_valid[`MT_L:SLOT] = tok_valid_late;
  end

  assign m_link_strobe = frame_start;

  logic [                     7:0] snapshot_win_rdata;
  logic [                     4:0] snapshot_status;
  logic [`MT_SNAPSHOT_ENTRY_W-1:0] snapshot_trigger_entry;
  logic [`MT_SNAPSHOT_VALID_W-1:0] snapshot_valid;
  logic [`MT_SNAPSHOT_ENTRY_W-1:0] snapshot_next;
  logic [          `MT_CNUM_W-1:0] snapshot_trigger_crossing;
  logic                            snapshot_upset;

  mt_snapshot #(
      .MAX_LINKS(MAX_LINKS)
  ) u_snapshot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tok_valid                (tok_valid),
      .tok_crossing_reset       (tok_crossing_reset),
      .cnum_next                (cnum_next),
      .link_error               (link_error),
      .captured_word            (captured_word),
      .captured_valid           (captured_valid),
      .captured_parity_fail     (captured_parity_fail),
      .captured_predict_fail    (captured_predict_fail),
      .m_link_data              (m_link_data),
      .m_link_strobe            (m_link_strobe),
      .frame_training           (frame_training),
      .frame_event              (frame_event),
      .frame_crossing           (frame_crossing),
      .cfg_snapshot_source      (cfg_snapshot_source),
      .cfg_snapshot_trigger     (cfg_snapshot_trigger),
      .cfg_snapshot_post        (cfg_snapshot_post),
      .cfg_snapshot_crossing    (cfg_snapshot_crossing),
      .snapshot_arm             (snapshot_arm),
      .snapshot_trigger         (snapshot_trigger),
      .snapshot_stop            (snapshot_stop),
      .snapshot_win_read        (snapshot_win_read),
      .snapshot_win_addr        (snapshot_win_addr),
      .snapshot_win_rdata       (snapshot_win_rdata),
      .snapshot_status          (snapshot_status),
      .snapshot_trigger_entry   (snapshot_trigger_entry),
      .snapshot_valid           (snapshot_valid),
      .snapshot_next            (snapshot_next),
      .snapshot_trigger_crossing(snapshot_trigger_crossing),
      .snapshot_upset           (snapshot_upset)
  );

  // Run state as the specification describes it
  logic                   run_armed;
  logic                   run_triggered;
  logic                   run_done;
  logic                   run_pending;
  logic                   entry_open;
  logic                   run_source;
  logic [     POST_W-1:0] run_post;
  logic [     POST_W-1:0] after_trigger;
  logic [    ENTRY_W-1:0] pointer;
  logic [    ENTRY_W-1:0] trigger_entry;
  logic [    VALID_W-1:0] valid_count;

  // Rows of this cycle for the run's source
  logic                   row_now;
  logic [ROW_INDEX_W-1:0] row_index;
  logic                   entry_first;
  logic                   entry_last;

  always @(*) begin
    row_now   = 1'b0;
    row_index = '0;
    if (run_source) begin
      for (int row = 0; row <= META_ROW; row++) begin
        if (since_frame == 4'(OUTPUT_FIRST + row)) begin
          row_now   = 1'b1;
          row_index = ROW_INDEX_W'(row);
        end
      end
    end else begin
      for (int row = 0; row <= INPUT_END - INPUT_FIRST; row++) begin
        if (tok_valid[INPUT_FIRST+row]) begin
          row_now = 1'b1;
          row_index = (row == INPUT_END - INPUT_FIRST) ? ROW_INDEX_W'(META_ROW) : ROW_INDEX_W'(row);
        end
      end
    end
  end

  assign entry_first = row_now && row_index == '0;
  assign entry_last  = row_now && row_index == ROW_INDEX_W'(META_ROW);

  // The trigger kinds' verdict on the entry that ends, as the unit works it out. Every kind and
  // every input it reads is free, so the proof covers them all. Whether a kind fires on the right
  // crossing is left to the unit's checker and the top-level cases.
  logic kind_hit;

  assign kind_hit = u_snapshot.hit_reg;

  // An arm is refused when a trigger kind cannot be seen from the source
  logic arm_refused;

  assign arm_refused = cfg_snapshot_source ? cfg_snapshot_trigger[`MT_TRIGGER_LINK] :
      |cfg_snapshot_trigger[TRIGGER_W-1:`MT_TRIGGER_FLAG_FIRST];

  // Next run state: the entry that ends settles first, then arm, trigger and stop in that order
  logic               armed_next;
  logic               triggered_next;
  logic               done_next;
  logic               pending_next;
  logic               open_next;
  logic               source_next;
  logic [ POST_W-1:0] post_next;
  logic [ POST_W-1:0] after_next;
  logic [ENTRY_W-1:0] pointer_next;
  logic [ENTRY_W-1:0] trigger_entry_next;
  logic [VALID_W-1:0] valid_next;
  logic               post_complete;

  always @(*) begin
    armed_next         = run_armed;
    triggered_next     = run_triggered;
    done_next          = run_done;
    pending_next       = run_pending;
    open_next          = entry_open;
    source_next        = run_source;
    post_next          = run_post;
    after_next         = after_trigger;
    pointer_next       = pointer;
    trigger_entry_next = trigger_entry;
    valid_next         = valid_count;
    post_complete      = 1'b0;

    if (entry_first && run_armed) begin
      open_next = 1'b1;
    end

    if (entry_last && entry_open) begin
      open_next    = 1'b0;
      pointer_next = pointer + 1'b1;
      if (valid_count != VALID_FULL) begin
        valid_next = valid_count + 1'b1;
      end
      if (!run_triggered && (run_pending || kind_hit)) begin
        triggered_next     = 1'b1;
        pending_next       = 1'b0;
        trigger_entry_next = pointer;
        after_next         = '0;
        post_complete      = run_post == '0;
      end else if (run_triggered) begin
        after_next    = after_trigger + 1'b1;
        post_complete = after_next == run_post;
      end
      if (post_complete) begin
        armed_next = 1'b0;
        done_next  = 1'b1;
      end
    end

    if (snapshot_arm && !arm_refused) begin
      armed_next         = 1'b1;
      triggered_next     = 1'b0;
      done_next          = 1'b0;
      pending_next       = 1'b0;
      open_next          = 1'b0;
      source_next        = cfg_snapshot_source;
      post_next          = cfg_snapshot_post;
      after_next         = '0;
      pointer_next       = '0;
      trigger_entry_next = '0;
      valid_next         = '0;
    end

    if (snapshot_trigger && armed_next && !triggered_next) begin
      pending_next = 1'b1;
    end

    // A stop during an entry leaves it empty. In a full ring that entry was the oldest.
    if (snapshot_stop && armed_next) begin
      if (open_next && valid_next == VALID_FULL) begin
        valid_next = VALID_FULL - 1'b1;
      end
      armed_next   = 1'b0;
      done_next    = 1'b1;
      pending_next = 1'b0;
      open_next    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_armed     <= 1'b0;
      run_triggered <= 1'b0;
      run_done      <= 1'b0;
      run_pending   <= 1'b0;
      entry_open    <= 1'b0;
      run_source    <= 1'b0;
      run_post      <= '0;
      after_trigger <= '0;
      pointer       <= '0;
      trigger_entry <= '0;
      valid_count   <= '0;
    end else begin
      run_armed     <= armed_next;
      run_triggered <= triggered_next;
      run_done      <= done_next;
      run_pending   <= pending_next;
      entry_open    <= open_next;
      run_source    <= source_next;
      run_post      <= post_next;
      after_trigger <= after_next;
      pointer       <= pointer_next;
      trigger_entry <= trigger_entry_next;
      valid_count   <= valid_next;
    end
  end

  // Rows the memory must take in this cycle
  logic                               write_expected;
  logic [`MT_SNAPSHOT_ROW_ADDR_W-1:0] address_expected;
  logic                               memory_write;

  assign write_expected = rst_n && ((entry_first && run_armed) || (row_now && !entry_first && entry_open));
  assign address_expected = {pointer, row_index};
  assign memory_write = rst_n && u_snapshot.u_ram.s_en && u_snapshot.u_ram.s_we;

  always @(*) begin
    if (started) begin
      // No row outside an armed run, so none once it is done or stopped
      if (!run_armed) begin
        assert (!memory_write);
      end

      // Every row of every entry of the run, at the ring pointer
      assert (memory_write == write_expected);
      if (write_expected) begin
        assert (u_snapshot.u_ram.s_addr == address_expected);
      end

      // A triggered run never holds more than SNAPSHOT_POST entries after its trigger entry, and
      // ends with the last of them
      if (run_triggered && run_armed) begin
        assert (after_trigger < run_post);
      end
      assert (snapshot_status[`MT_SNAPSHOT_STATUS_ARMED] == run_armed);
      assert (snapshot_status[`MT_SNAPSHOT_STATUS_TRIGGERED] == run_triggered);
      assert (snapshot_status[`MT_SNAPSHOT_STATUS_DONE] == run_done);
      assert (snapshot_trigger_entry == trigger_entry);
      assert (snapshot_next == pointer);
      assert (snapshot_valid == valid_count);
    end
  end

  // Helper invariants for the induction, proved with the rest: the voted copies agree, the
  // unit's own run state is ours, and its frame age is our count since the strobe.
  always @(*) begin
    if (started) begin
      assert (since_token != '0 && since_token <= 4'(SLOT));
      assert (since_frame != '0 && since_frame <= 4'(SLOT));
      assert (!snapshot_upset);
      assert (u_snapshot.pending == run_pending);
      assert (u_snapshot.capturing == entry_open);
      assert (u_snapshot.run_source == run_source);
      assert (u_snapshot.run_post == run_post);
      if (entry_open) begin
        assert (run_armed);
        if (run_source) begin
          assert (since_frame > 4'(OUTPUT_FIRST) && since_frame <= 4'(OUTPUT_END));
        end else begin
          assert (since_token > 4'(INPUT_FIRST) && since_token <= 4'(INPUT_END));
        end
      end
      if (run_triggered) begin
        assert (u_snapshot.post_left == run_post - after_trigger);
      end
      for (int age = 1; age <= OUTPUT_END; age++) begin
        assert (u_snapshot.frame_age[age] == (since_frame == 4'(age)));
      end
    end
  end

endmodule
