`include "mt_defs.vh"

// Alignment of one input link. We keep the last three words with a valid bit
// each, qualify all 32 offsets at token position 1, step the lock machine once
// per crossing at position 2, and register the four codes at the lock offset at
// the end of position 3. The runs count on every crossing. The search locks to
// an offset only after it has led three quiet crossings in a row, and a lock
// is dropped when another offset's run saturates beside it, so a copy of the
// header in the payload wins a search only where the header fails on two of
// three counted crossings in a row. The valid bits, the lock state, the quiet
// count with its first bit and the run counters are triplicated. A link that
// selects the pattern generator captures the generated word, and a word cut
// from a flagged generated word is not delivered.
module mt_link_lock (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     capture_step,
    input  wire                                     qualify_step,
    input  wire                                     decide_step,
    input  wire                                     select_step,
    input  wire                                     strobe,
    input  wire [                   `MT_LINK_W-1:0] link_data,
    input  wire                                     gen_select,
    input  wire [                   `MT_LINK_W-1:0] gen_word,
    input  wire                                     gen_fail_high,
    input  wire                                     gen_fail_low,
    input  wire                                     gen_parity_fail,
    input  wire                                     gen_predict_fail,
    input  wire [           `MT_PATTERN_SLIP_W-1:0] slip,
    input  wire                                     restart,
    input  wire                                     restart_stream,
    input  wire                                     enable,
    input  wire [                    `MT_RUN_W-1:0] lock_n,
    input  wire [                   `MT_LOSS_W-1:0] loss_n,
    output wire [`MT_CELLS_PER_LINK*`MT_CODE_W-1:0] cells,
    output wire                                     deliver,
    output wire                                     error,
    output wire [                    `MT_TAG_W-1:0] tag,
    output wire                                     locked,
    output wire [                   `MT_LINK_W-1:0] captured_word,
    output wire                                     captured_valid_now,
    output wire                                     captured_parity_fail,
    output wire                                     captured_predict_fail,
    output wire                                     upset
);

  localparam WORD_W = `MT_LINK_W;
  localparam PAIR_W = 2 * `MT_LINK_W;
  localparam OFFSETS = `MT_OFFSETS;
  localparam OFFSET_W = `MT_OFFSET_W;
  localparam RUN_W = `MT_RUN_W;
  localparam RUNS_W = `MT_OFFSETS * `MT_RUN_W;
  localparam LOSS_W = `MT_LOSS_W;
  localparam TAG_W = `MT_TAG_W;
  localparam CODE_W = `MT_CODE_W;
  localparam CODES = `MT_CELLS_PER_LINK;
  localparam CELLS_W = `MT_CELLS_PER_LINK * `MT_CODE_W;
  localparam MARKER_BIT = 31;
  localparam TAG_LO = 28;
  localparam ALIGNED_W = TAG_LO + TAG_W;
  localparam PREV2_W = TAG_LO + TAG_W - 1;
  localparam PRIOR_W = OFFSETS + TAG_W - 1;
  localparam [TAG_W-1:0] TAG_STEP = 1;
  localparam [TAG_W-1:0] TAG_WRAP_FROM = 3;
  localparam [TAG_W-1:0] TAG_WRAP_TO = 0;
  localparam [RUN_W-1:0] RUN_STEP = 1;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam [RUN_W-1:0] RUN_TWO = 2;
  localparam [LOSS_W:0] LOSS_STEP = 1;
  localparam QUIET_W = 2;
  localparam [QUIET_W-1:0] QUIET_STEP = 1;
  localparam [QUIET_W-1:0] QUIET_FULL = {QUIET_W{1'b1}};
  localparam [QUIET_W-1:0] QUIET_BEFORE_LOCK = QUIET_FULL - QUIET_STEP;
  localparam CAPTURED_N = 3;
  localparam CUR_WORD = 0;
  localparam PREV_WORD = 1;
  localparam PREV2_WORD = 2;
  localparam SLIP_W = `MT_PATTERN_SLIP_W;

  // Word capture
  reg  [ WORD_W-1:0] cur_reg;
  reg  [ WORD_W-1:0] prev_reg;
  reg  [PREV2_W-1:0] prev2_reg;

  wire [ PAIR_W-1:0] pair;
  wire [PRIOR_W-1:0] prior_tags;

  wire [ WORD_W-1:0] source_word;

  assign source_word = gen_select ? gen_word : link_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_reg   <= {WORD_W{1'b0}};
      prev_reg  <= {WORD_W{1'b0}};
      prev2_reg <= {PREV2_W{1'b0}};
    end else if (capture_step) begin
      cur_reg   <= strobe ? source_word : {WORD_W{1'b0}};
      prev_reg  <= cur_reg;
      prev2_reg <= prev_reg[PREV2_W-1:0];
    end
  end

  // Generator failure bits of the captured words
  // Only a generated word captured with a strobe carries them.
  wire gen_taken;
  reg  fail_high_reg;
  reg  fail_low_reg;
  reg  fail_high_prev_reg;
  reg  fail_low_prev_reg;
  reg  parity_fail_reg;
  reg  predict_fail_reg;

  assign gen_taken = strobe & gen_select;

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_high_reg      <= 1'b0;
      fail_low_reg       <= 1'b0;
      fail_high_prev_reg <= 1'b0;
      fail_low_prev_reg  <= 1'b0;
      parity_fail_reg    <= 1'b0;
      predict_fail_reg   <= 1'b0;
    end else if (capture_step) begin
      fail_high_reg      <= gen_taken & gen_fail_high;
      fail_low_reg       <= gen_taken & gen_fail_low;
      fail_high_prev_reg <= fail_high_reg;
      fail_low_prev_reg  <= fail_low_reg;
      parity_fail_reg    <= gen_taken & gen_parity_fail;
      predict_fail_reg   <= gen_taken & gen_predict_fail;
    end
  end

  assign captured_word         = cur_reg;
  assign captured_parity_fail  = parity_fail_reg;
  assign captured_predict_fail = predict_fail_reg;

  assign pair                  = {prev_reg, cur_reg};
  assign prior_tags            = {prev2_reg, prev_reg[WORD_W-1:TAG_LO]};

  // Valid bits of the captured words
  // A restart onto a new stream (source or slip) at the lock decision leaves
  // only the word captured from the new stream valid.
  wire [CAPTURED_N-1:0] captured_valid;
  wire [CAPTURED_N-1:0] captured_valid_next;
  wire                  stream_step;
  wire                  captured_valid_mismatch;

  assign stream_step = decide_step & restart_stream;
  assign captured_valid_next = capture_step ? {captured_valid[CAPTURED_N-2:0], strobe} :
      {{(CAPTURED_N - 1) {1'b0}}, captured_valid[CUR_WORD]};

  mt_tmr_reg #(
      .WIDTH      (CAPTURED_N),
      .RESET_VALUE({CAPTURED_N{1'b0}})
  ) u_captured_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (capture_step | stream_step),
      .d       (captured_valid_next),
      .q       (captured_valid),
      .mismatch(captured_valid_mismatch)
  );

  // Offset qualification
  // Offset 0 reads only this crossing's word and follows the previous one.
  // Every other offset reaches one word further back on both sides, so it
  // needs all three words valid. The zero words of reset and of a missing
  // strobe would otherwise pass as tag 0.
  wire               window_valid_first;
  wire               window_valid_rest;
  wire [OFFSETS-1:0] qualify;
  reg  [OFFSETS-1:0] qualify_reg;

  assign window_valid_first = captured_valid[CUR_WORD] & captured_valid[PREV_WORD];
  assign window_valid_rest  = window_valid_first & captured_valid[PREV2_WORD];

  genvar offset;
  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_offset
      wire             marker;
      wire [TAG_W-1:0] tag_now;
      wire [TAG_W-1:0] tag_before;
      wire             follows;

      assign marker = pair[offset+MARKER_BIT];
      assign tag_now = pair[offset+TAG_LO+:TAG_W];
      assign tag_before = prior_tags[offset+:TAG_W];
      assign follows = (tag_now == tag_before + TAG_STEP) |
          ((tag_now == TAG_WRAP_TO) & (tag_before == TAG_WRAP_FROM));
      if (offset == 0) begin : g_first
        assign qualify[offset] = window_valid_first & marker & follows;
      end else begin : g_rest
        assign qualify[offset] = window_valid_rest & marker & follows;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      qualify_reg <= {OFFSETS{1'b0}};
    end else if (qualify_step) begin
      qualify_reg <= qualify;
    end
  end

  // Lock state
  wire                lock_flag;
  wire [OFFSET_W-1:0] lock_offset;
  wire [  LOSS_W-1:0] loss_count;
  wire [  RUNS_W-1:0] run_counts;
  wire [ QUIET_W-1:0] quiet_count;
  reg                 lock_flag_next;
  reg  [OFFSET_W-1:0] lock_offset_next;
  reg  [  LOSS_W-1:0] loss_count_next;
  reg  [  RUNS_W-1:0] run_counts_next;
  reg  [ QUIET_W-1:0] quiet_count_next;
  wire                quiet_first;
  reg                 quiet_first_next;
  wire                lock_flag_mismatch;
  wire                lock_offset_mismatch;
  wire                loss_count_mismatch;
  wire                run_counts_mismatch;
  wire                quiet_count_mismatch;
  wire                quiet_first_mismatch;

  mt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_lock_flag (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (decide_step),
      .d       (lock_flag_next),
      .q       (lock_flag),
      .mismatch(lock_flag_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (OFFSET_W),
      .RESET_VALUE({OFFSET_W{1'b0}})
  ) u_lock_offset (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (decide_step),
      .d       (lock_offset_next),
      .q       (lock_offset),
      .mismatch(lock_offset_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (LOSS_W),
      .RESET_VALUE({LOSS_W{1'b0}})
  ) u_loss_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (decide_step),
      .d       (loss_count_next),
      .q       (loss_count),
      .mismatch(loss_count_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (RUNS_W),
      .RESET_VALUE({RUNS_W{1'b0}})
  ) u_run_counts (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (decide_step),
      .d       (run_counts_next),
      .q       (run_counts),
      .mismatch(run_counts_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (QUIET_W),
      .RESET_VALUE({QUIET_W{1'b0}})
  ) u_quiet_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (decide_step),
      .d       (quiet_count_next),
      .q       (quiet_count),
      .mismatch(quiet_count_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_quiet_first (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (decide_step),
      .d       (quiet_first_next),
      .q       (quiet_first),
      .mismatch(quiet_first_mismatch)
  );

  assign upset = captured_valid_mismatch | lock_flag_mismatch | lock_offset_mismatch |
      loss_count_mismatch | run_counts_mismatch | quiet_count_mismatch | quiet_first_mismatch;

  // Run counters
  // The runs count only crossings whose three words are all valid, so every
  // offset starts its run on the same crossing. An input link reset clears the
  // runs before this crossing is counted; a restart onto a new stream counts
  // nothing until its three words come from the new stream.
  wire               count_crossing;
  wire [ RUNS_W-1:0] run_counts_search;
  wire [OFFSETS-1:0] run_long;
  wire [OFFSETS-1:0] run_full;

  assign count_crossing = (&captured_valid) & ~restart_stream;

  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_run
      wire [RUN_W-1:0] run_before;
      wire [RUN_W-1:0] run_step;
      wire             run_on;

      assign run_before = restart ? {RUN_W{1'b0}} : run_counts[offset*RUN_W+:RUN_W];
      assign run_step = (run_before == RUN_MAX) ? RUN_MAX : run_before + RUN_STEP;
      assign run_on = qualify_reg[offset] & count_crossing;
      assign run_counts_search[offset*RUN_W+:RUN_W] = run_on ? run_step : {RUN_W{1'b0}};
      assign run_long[offset] = run_on & (run_before != {RUN_W{1'b0}});
      assign run_full[offset] = run_on & (run_before >= RUN_MAX - RUN_STEP);
    end
  endgenerate

  // Leading offset
  // A tree of compares keeps the longer run of each pair with its offset. A
  // node is tied when its two runs are equal or the side it keeps is tied, so
  // the root is untied only when one offset's run is longer than all others.
  // Node i has children 2i + 1 and 2i + 2; offset o is leaf OFFSETS - 1 + o.
  localparam NODES = 2 * OFFSETS - 1;
  localparam LEAF_0 = OFFSETS - 1;

  wire [   NODES*RUN_W-1:0] node_run;
  wire [NODES*OFFSET_W-1:0] node_offset;
  wire [         NODES-1:0] node_tied;
  wire [      OFFSET_W-1:0] pick;
  wire                      found;

  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_leaf
      localparam [OFFSET_W-1:0] LEAF_OFFSET = offset;

      assign node_run[(LEAF_0+offset)*RUN_W+:RUN_W] = run_counts_search[offset*RUN_W+:RUN_W];
      assign node_offset[(LEAF_0+offset)*OFFSET_W+:OFFSET_W] = LEAF_OFFSET;
      assign node_tied[LEAF_0+offset] = 1'b0;
    end

    for (offset = 0; offset < LEAF_0; offset = offset + 1) begin : g_node
      localparam LEFT = 2 * offset + 1;
      localparam RIGHT = 2 * offset + 2;

      wire [RUN_W-1:0] left_run;
      wire [RUN_W-1:0] right_run;
      wire             right_longer;

      assign left_run = node_run[LEFT*RUN_W+:RUN_W];
      assign right_run = node_run[RIGHT*RUN_W+:RUN_W];
      assign right_longer = right_run > left_run;
      assign node_run[offset*RUN_W+:RUN_W] = right_longer ? right_run : left_run;
      assign node_offset[offset*OFFSET_W+:OFFSET_W] = right_longer ?
          node_offset[RIGHT*OFFSET_W+:OFFSET_W] : node_offset[LEFT*OFFSET_W+:OFFSET_W];
      assign node_tied[offset] = (right_run == left_run) |
          (right_longer ? node_tied[RIGHT] : node_tied[LEFT]);
    end
  endgenerate

  // Second long run
  // A pair tree over the offsets whose runs have reached 2 tells whether two
  // or more have, so a crossing is quiet only with the leader alone.
  wire [NODES-1:0] node_long;
  wire [NODES-1:0] node_two_long;

  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_long_leaf
      assign node_long[LEAF_0+offset]     = run_long[offset];
      assign node_two_long[LEAF_0+offset] = 1'b0;
    end

    for (offset = 0; offset < LEAF_0; offset = offset + 1) begin : g_long_node
      localparam LEFT = 2 * offset + 1;
      localparam RIGHT = 2 * offset + 2;

      assign node_long[offset] = node_long[LEFT] | node_long[RIGHT];
      assign node_two_long[offset] = node_two_long[LEFT] | node_two_long[RIGHT] |
          (node_long[LEFT] & node_long[RIGHT]);
    end
  endgenerate

  // Quiet count
  // The count grows only while one offset leads every quiet crossing, and we
  // tell that from the leader's run instead of keeping its offset. On a quiet
  // crossing every other offset's run is below 2. So on the next crossing
  // the same leader, if it qualifies, leads again with a run of 2 or more,
  // while any other leader has a run of 2 at most. A run of 3 or more is
  // therefore the same leader and a run of 1 a new one. A run of 2 is the
  // same leader only when the last quiet crossing's leader had a run of 1,
  // which quiet_first records; otherwise that leader had 2 or more and has
  // failed. quiet_first means nothing while the quiet count is 0.
  wire [  RUN_W-1:0] leader_run;
  wire               quiet;
  wire               same_leader;
  wire [QUIET_W-1:0] quiet_before;
  wire [QUIET_W-1:0] quiet_search;
  wire               quiet_first_search;

  assign leader_run = node_run[RUN_W-1:0];
  assign quiet = ~node_tied[0] & ~node_two_long[0];
  assign same_leader = (leader_run > RUN_TWO) | ((leader_run == RUN_TWO) & quiet_first);
  assign quiet_before = restart ? {QUIET_W{1'b0}} : quiet_count;
  assign quiet_search = ~quiet ? {QUIET_W{1'b0}} : ~same_leader ? QUIET_STEP :
      (quiet_before == QUIET_FULL) ? QUIET_FULL : quiet_before + QUIET_STEP;
  assign quiet_first_search = quiet & (leader_run == RUN_STEP);

  assign pick = node_offset[OFFSET_W-1:0];
  assign found = quiet & same_leader & (quiet_before >= QUIET_BEFORE_LOCK) & (leader_run >= lock_n);

  // Second follower during lock
  // Another offset whose run saturates beside the lock offset follows as well
  // as the header, so the link can no longer tell which one to deliver.
  wire [OFFSETS-1:0] lock_select;
  wire               follower;

  assign lock_select = {{(OFFSETS - 1) {1'b0}}, 1'b1} << lock_offset;
  assign follower    = |(run_full & ~lock_select);

  // Header check at the lock offset
  wire            header_ok;
  wire [LOSS_W:0] loss_step;
  wire            loss_limit;
  wire            searching;

  assign header_ok  = qualify_reg[lock_offset];
  assign loss_step  = {1'b0, loss_count} + LOSS_STEP;
  assign loss_limit = loss_step >= {1'b0, loss_n};
  assign searching  = ~lock_flag | restart;

  // Lock decision
  always @(*) begin
    lock_flag_next   = lock_flag;
    lock_offset_next = lock_offset;
    loss_count_next  = {LOSS_W{1'b0}};
    run_counts_next  = run_counts_search;
    quiet_count_next = {QUIET_W{1'b0}};
    quiet_first_next = 1'b0;
    if (searching) begin
      if (found) begin
        lock_flag_next   = 1'b1;
        lock_offset_next = pick;
      end else begin
        lock_flag_next   = 1'b0;
        quiet_count_next = quiet_search;
        quiet_first_next = quiet_first_search;
      end
    end else if (follower || (!header_ok && loss_limit)) begin
      lock_flag_next  = 1'b0;
      run_counts_next = {RUNS_W{1'b0}};
    end else if (!header_ok) begin
      loss_count_next = loss_step[LOSS_W-1:0];
    end
  end

  // Code selection at the lock offset
  wire [ALIGNED_W-1:0] aligned;
  wire [  CELLS_W-1:0] codes;
  wire                 deliver_next;
  reg  [  CELLS_W-1:0] cells_reg;
  reg                  deliver_reg;
  reg                  error_reg;
  reg  [    TAG_W-1:0] tag_reg;

  assign aligned = pair[{1'b0, lock_offset}+:ALIGNED_W];

  genvar code;
  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_code
      assign codes[code*CODE_W+:CODE_W] = aligned[(CODES-1-code)*CODE_W+:CODE_W];
    end
  endgenerate

  // Bits of flagged words in the aligned word
  // With lock offset o and slip k, the aligned word takes the high part of this capture always,
  // its low part when o < k, the low part of the capture before when o > 0 and k > 0, and the
  // high part of the capture before when o > k.
  wire [SLIP_W-1:0] lock_offset_cut;
  wire              takes_flagged;

  assign lock_offset_cut = lock_offset;
  assign takes_flagged = fail_high_reg | ((lock_offset_cut < slip) & fail_low_reg) |
      ((lock_offset_cut != {SLIP_W{1'b0}}) & (slip != {SLIP_W{1'b0}}) & fail_low_prev_reg) |
      ((lock_offset_cut > slip) & fail_high_prev_reg);

  assign deliver_next = enable & lock_flag & header_ok & ~takes_flagged;

  always @(posedge clk) begin
    if (!rst_n) begin
      cells_reg   <= {CELLS_W{1'b0}};
      deliver_reg <= 1'b0;
      error_reg   <= 1'b0;
      tag_reg     <= {TAG_W{1'b0}};
    end else if (select_step) begin
      cells_reg   <= deliver_next ? codes : {CELLS_W{1'b0}};
      deliver_reg <= deliver_next;
      error_reg   <= enable & ~deliver_next;
      tag_reg     <= aligned[TAG_LO+:TAG_W];
    end
  end

  assign cells              = cells_reg;
  assign deliver            = deliver_reg;
  assign error              = error_reg;
  assign tag                = tag_reg;
  assign locked             = lock_flag;
  assign captured_valid_now = captured_valid[CUR_WORD];

endmodule
