// Lock within LOCK_N searching crossings of clean words at one offset, for mt_link_lock
`include "mt_defs.vh"

module link_lock_harness #(
    parameter int STEADY = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  strobe,
    input logic [`MT_LINK_W-1:0] link_data,
    input logic                  restart,
    input logic                  enable,
    input logic [ `MT_RUN_W-1:0] lock_n,
    input logic [`MT_LOSS_W-1:0] loss_n,
    input logic [`MT_OFFSET_W-1:0] target,
    input logic [`MT_LINK_W-1:0] steady_word
);

  localparam int WORD_W = `MT_LINK_W;
  localparam int RUN_W = `MT_RUN_W;
  localparam int LOSS_W = `MT_LOSS_W;
  localparam int TAG_W = `MT_TAG_W;
  localparam int OFFSET_W = `MT_OFFSET_W;
  localparam int TAG_LO = 28;
  localparam int MARKER_BIT = 31;
  localparam int PHASES = 4;

  logic [                      1:0] phase;
  logic                             capture_step;
  logic                             qualify_step;
  logic                             decide_step;
  logic                             select_step;
  logic [`MT_CELLS_PER_LINK*`MT_CODE_W-1:0] cells;
  logic                             deliver;
  logic                             error;
  logic [TAG_W-1:0]                 tag;
  logic                             locked;
  logic                             upset;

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
      .clk         (clk),
      .rst_n       (rst_n),
      .capture_step(capture_step),
      .qualify_step(qualify_step),
      .decide_step (decide_step),
      .select_step (select_step),
      .strobe      (strobe),
      .link_data   (link_data),
      .restart     (restart),
      .enable      (enable),
      .lock_n      (lock_n),
      .loss_n      (loss_n),
      .cells       (cells),
      .deliver     (deliver),
      .error       (error),
      .tag         (tag),
      .locked      (locked),
      .upset       (upset)
  );

  // Captured words as the specification defines them
  logic [WORD_W-1:0] word_now;
  logic [WORD_W-1:0] word_before;
  logic [WORD_W-1:0] word_before2;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_now <= '0;
      word_before <= '0;
      word_before2 <= '0;
    end else if (capture_step) begin
      word_now <= strobe ? link_data : '0;
      word_before <= word_now;
      word_before2 <= word_before;
    end
  end

  // Qualification of the target offset
  logic [2*WORD_W-1:0] pair_now;
  logic [2*WORD_W-1:0] pair_before;
  logic [WORD_W-1:0] aligned_now;
  logic [WORD_W-1:0] aligned_before;
  logic [TAG_W-1:0] tag_now;
  logic [TAG_W-1:0] tag_before;
  logic strobe_seen;
  logic target_clean;

  assign pair_now = {word_before, word_now};
  assign pair_before = {word_before2, word_before};
  assign aligned_now = pair_now[target+:WORD_W];
  assign aligned_before = pair_before[target+:WORD_W];
  assign tag_now = aligned_now[TAG_LO+:TAG_W];
  assign tag_before = aligned_before[TAG_LO+:TAG_W];
  assign target_clean = strobe_seen && aligned_now[MARKER_BIT] &&
      (tag_now == tag_before + 1'b1 || (tag_now == 3'd0 && tag_before == 3'd3));

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_seen <= 1'b0;
    end else if (capture_step) begin
      strobe_seen <= strobe;
    end
  end

  // Searching crossings in a row on which the target qualified
  logic [3:0] clean_run;
  logic       searching;
  logic       decided;

  assign searching = !locked || restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_run <= '0;
      decided <= 1'b0;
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

  // Steady pattern: the same word with every strobe
  logic [1:0] steady_captures;
  logic       locked_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      steady_captures <= '0;
      locked_before <= 1'b0;
    end else begin
      if (capture_step && steady_captures != 2'd3) begin
        steady_captures <= steady_captures + 1'b1;
      end
      if (decide_step) begin
        locked_before <= locked;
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
    if (STEADY != 0) begin
      assume (strobe);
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

  // A steady pattern qualifies nowhere once three words of it are captured
  always @(posedge clk) begin
    if (started && rst_n && decided && STEADY != 0 && steady_captures == 2'd3) begin
      if (!locked_before) begin
        assert (!locked);
      end
    end
  end

endmodule
