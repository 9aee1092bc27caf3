// Lock decision, run counters, quiet count, valid bits and loss of mt_link_lock against a model of the lock rules
`include "mt_defs.vh"

module link_lock_harness #(
    parameter int STEADY = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  strobe,
    input logic [`MT_LINK_W-1:0] link_data,
    input logic                  restart,
    input logic                  restart_stream,
    input logic                  enable,
    input logic [ `MT_RUN_W-1:0] lock_n,
    input logic [`MT_LOSS_W-1:0] loss_n,
    input logic [`MT_LINK_W-1:0] steady_word
);

  localparam int WORD_W = `MT_LINK_W;
  localparam int RUN_W = `MT_RUN_W;
  localparam int LOSS_W = `MT_LOSS_W;
  localparam int TAG_W = `MT_TAG_W;
  localparam int OFFSETS = `MT_OFFSETS;
  localparam int OFFSET_W = `MT_OFFSET_W;
  localparam int LEADERS_W = OFFSET_W + 1;
  localparam int TAG_LO = 28;
  localparam int MARKER_BIT = 31;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic [                              1:0] phase;
  logic                                     capture_step;
  logic                                     qualify_step;
  logic                                     decide_step;
  logic                                     select_step;
  logic [`MT_CELLS_PER_LINK*`MT_CODE_W-1:0] cells;
  logic                                     deliver;
  logic                                     error;
  logic [                        TAG_W-1:0] tag;
  logic                                     locked;
  logic                                     upset;

  // One crossing every four cycles, steps at positions 0 to 3
  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign capture_step = rst_n && phase == 2'd0;
  assign qualify_step = rst_n && phase == 2'd1;
  assign decide_step  = rst_n && phase == 2'd2;
  assign select_step  = rst_n && phase == 2'd3;

  mt_link_lock u_lock (
      .clk                  (clk),
      .rst_n                (rst_n),
      .capture_step         (capture_step),
      .qualify_step         (qualify_step),
      .decide_step          (decide_step),
      .select_step          (select_step),
      .strobe               (strobe),
      .link_data            (link_data),
      .gen_select           (1'b0),
      .gen_word             ('0),
      .gen_fail_high        (1'b0),
      .gen_fail_low         (1'b0),
      .gen_parity_fail      (1'b0),
      .gen_predict_fail     (1'b0),
      .slip                 ('0),
      .restart              (restart),
      .restart_stream       (restart_stream),
      .enable               (enable),
      .lock_n               (lock_n),
      .loss_n               (loss_n),
      .cells                (cells),
      .deliver              (deliver),
      .error                (error),
      .tag                  (tag),
      .locked               (locked),
      .captured_word        (),
      .captured_valid_now   (),
      .captured_parity_fail (),
      .captured_predict_fail(),
      .upset                (upset)
  );

  // Settings held from reset on
  logic started;
  logic [RUN_W+LOSS_W+WORD_W-1:0] settings;
  logic [RUN_W+LOSS_W+WORD_W-1:0] settings_before;

  assign settings = {lock_n, loss_n, steady_word};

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
    assume (lock_n >= 3'd1);
    assume (loss_n >= 3'd2);
    // The aligner raises restart with every restart onto a new stream
    assume (!restart_stream || restart);
    // Strobes may be missing, and every word that comes with one is the same
    if (STEADY != 0 && strobe) begin
      assume (link_data == steady_word);
    end
  end

  logic [WORD_W-1:0] source_word;

  assign source_word = link_data;

  `include "mt_link_lock_model.svh"

  // Other runs after a quiet crossing
  // The unit keeps no leader offset. It tells the same leader from the runs,
  // which works because after a quiet crossing every other run is below the
  // leader's and below 2. We assert this for the induction.
  logic [OFFSETS-1:0] behind_leader;

  for (genvar offset = 0; offset < OFFSETS; offset++) begin : g_behind
    assign behind_leader[offset] = model_quiet == '0 || OFFSET_W'(offset) == model_quiet_by ||
        (model_run[offset] <= RUN_W'(1) && model_run[offset] < leader_run);
  end

  if (STEADY == 0) begin : g_rules
    always @(posedge clk) begin
      if (started && rst_n) begin
        // State against the model
        assert (u_lock.captured_valid == valid);
        assert (u_lock.run_counts == model_runs);
        assert (u_lock.quiet_count == model_quiet);
        assert (u_lock.quiet_first == leader_first);
        assert (locked == model_locked);
        assert (!locked || u_lock.lock_offset == model_offset);
        assert (u_lock.loss_count == model_loss);

        // Lock to the leader on the third quiet crossing in a row
        if (decided && searched) begin
          assert (locked == was_lock_now);
          assert (!was_lock_now || u_lock.lock_offset == was_leader);
        end

        // No lock after a tie at the highest run or a second run of 2 or more on the last three crossings
        if (decided && searched && locked) begin
          assert (calm_history == 3'b111);
        end

        // The three crossings before a lock are led by the lock offset
        if (decided && searched && locked) begin
          assert (leader_history == {3{u_lock.lock_offset}});
        end

        // After a quiet crossing its leader's run is at least the quiet count and every other run is lower and below 2
        if (model_quiet != '0) begin
          assert (leader_run >= RUN_W'(model_quiet));
        end
        assert (&behind_leader);

        // The history of calm crossings and leaders agrees with the quiet count
        if (model_quiet != '0) begin
          assert (calm_history[0] && leader_history[0] == model_quiet_by);
        end
        if (model_quiet >= 2'd2) begin
          assert (calm_history[1] && leader_history[1] == model_quiet_by);
        end

        // Runs only from crossings with three valid words and no stream restart
        if (decided && !was_counted) begin
          assert (u_lock.run_counts == '0);
        end

        // Only cur stays valid after a restart onto a new stream
        if (decided && stream_restarted) begin
          assert (u_lock.captured_valid == {2'b00, cur_valid_before});
        end

        // Drop when another offset's run reaches 7
        if (decided && held && was_rivalled) begin
          assert (!locked);
        end

        // A dropped lock clears the runs, the loss count and the quiet count
        if (decided && held && !locked) begin
          assert (u_lock.run_counts == '0);
          assert (u_lock.loss_count == '0);
          assert (u_lock.quiet_count == '0);
        end

        // Loss count zero while searching and below LOSS_N, quiet count zero during lock
        if (locked) begin
          assert (u_lock.quiet_count == '0);
        end else begin
          assert (u_lock.loss_count == '0);
        end
        if (decided && locked) begin
          assert (u_lock.loss_count < loss_n_used);
        end

        // Cells and the error flag of the crossing
        if (selected) begin
          assert (deliver == expect_deliver);
          assert (error == (expect_enable && !expect_deliver));
          assert (deliver || cells == '0);
        end
      end
    end
  end else begin : g_steady
    // A steady pattern never locks, from the first captured word on
    always @(posedge clk) begin
      if (started && rst_n) begin
        assert (!locked);
      end
    end
  end

endmodule
