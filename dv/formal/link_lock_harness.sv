// Lock within LOCK_N qualifying crossings at one offset, and no lock on a steady pattern, for mt_link_lock
`include "mt_defs.vh"

module link_lock_harness #(
    parameter int STEADY = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    strobe,
    input logic [  `MT_LINK_W-1:0] link_data,
    input logic                    restart,
    input logic                    enable,
    input logic [   `MT_RUN_W-1:0] lock_n,
    input logic [  `MT_LOSS_W-1:0] loss_n,
    input logic [`MT_OFFSET_W-1:0] target,
    input logic [  `MT_LINK_W-1:0] steady_word
);

  localparam int WORD_W = `MT_LINK_W;
  localparam int RUN_W = `MT_RUN_W;
  localparam int LOSS_W = `MT_LOSS_W;
  localparam int TAG_W = `MT_TAG_W;
  localparam int OFFSET_W = `MT_OFFSET_W;
  localparam int TAG_LO = 28;
  localparam int MARKER_BIT = 31;
  localparam int PHASES = 4;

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

  // Captured words and their valid bits as the specification defines them
  logic [WORD_W-1:0] word_now;
  logic [WORD_W-1:0] word_before;
  logic [WORD_W-1:0] word_before2;
  logic [       2:0] word_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_now <= '0;
      word_before <= '0;
      word_before2 <= '0;
      word_valid <= '0;
    end else if (capture_step) begin
      word_now <= strobe ? link_data : '0;
      word_before <= word_now;
      word_before2 <= word_before;
      word_valid <= {word_valid[1:0], strobe};
    end
  end

  // Qualification of the target offset
  logic [2*WORD_W-1:0] pair_now;
  logic [2*WORD_W-1:0] pair_before;
  logic [WORD_W-1:0] aligned_now;
  logic [WORD_W-1:0] aligned_before;
  logic [TAG_W-1:0] tag_now;
  logic [TAG_W-1:0] tag_before;
  logic window_valid;
  logic target_clean;

  assign pair_now = {word_before, word_now};
  assign pair_before = {word_before2, word_before};
  assign aligned_now = pair_now[target+:WORD_W];
  assign aligned_before = pair_before[target+:WORD_W];
  assign tag_now = aligned_now[TAG_LO+:TAG_W];
  assign tag_before = aligned_before[TAG_LO+:TAG_W];
  assign window_valid = target == '0 ? word_valid[1:0] == 2'b11 : word_valid == 3'b111;
  assign target_clean = window_valid && aligned_now[MARKER_BIT] &&
      (tag_now == tag_before + 1'b1 || (tag_now == 3'd0 && tag_before == 3'd3));

  // Searching crossings in a row on which the target qualified
  logic [3:0] clean_run;
  logic       searching;
  logic       decided;

  assign searching = !locked || restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_run <= '0;
      decided   <= 1'b0;
    end else begin
      decided <= decide_step;
      if (decide_step) begin
        if (!searching || !target_clean) begin
          clean_run <= '0;
        end else if (restart) begin
          clean_run <= 4'd1;
        end else if (clean_run != 4'd15) begin
          clean_run <= clean_run + 1'b1;
        end
      end
    end
  end

  // Settings and target offset held for the whole run
  logic started;
  logic [RUN_W+LOSS_W+OFFSET_W+WORD_W-1:0] settings;
  logic [RUN_W+LOSS_W+OFFSET_W+WORD_W-1:0] settings_before;

  assign settings = {lock_n, loss_n, target, steady_word};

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
    // Strobes may be missing, and every word that comes with one is the same
    if (STEADY != 0 && strobe) begin
      assume (link_data == steady_word);
    end
  end

  // Lock bound
  always @(posedge clk) begin
    if (started && rst_n && decided && STEADY == 0) begin
      if (clean_run >= {1'b0, lock_n}) begin
        assert (locked);
      end
    end
  end

  // A steady pattern never locks, from the first captured word on
  always @(posedge clk) begin
    if (started && rst_n && STEADY != 0) begin
      assert (!locked);
    end
  end

endmodule
