// Lock decision, run counters, quiet count, valid bits and loss of one link against a model of the lock rules
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_link_lock_checker (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     capture_step,
    input logic                                     decide_step,
    input logic                                     select_step,
    input logic                                     strobe,
    input logic [                   `MT_LINK_W-1:0] source_word,
    input logic                                     gen_select,
    input logic                                     gen_fail_high,
    input logic                                     gen_fail_low,
    input logic                                     restart,
    input logic                                     restart_stream,
    input logic                                     enable,
    input logic [                    `MT_RUN_W-1:0] lock_n,
    input logic [                   `MT_LOSS_W-1:0] loss_n,
    input logic [                              2:0] captured_valid,
    input logic [        `MT_OFFSETS*`MT_RUN_W-1:0] run_counts,
    input logic [                              1:0] quiet_count,
    input logic                                     quiet_first,
    input logic [                 `MT_OFFSET_W-1:0] lock_offset,
    input logic [                   `MT_LOSS_W-1:0] loss_count,
    input logic [`MT_CELLS_PER_LINK*`MT_CODE_W-1:0] cells,
    input logic                                     deliver,
    input logic                                     error,
    input logic                                     locked
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  `include "mt_link_lock_model.svh"

  // Generator failures of the captured words, for the delivery rule
  logic flagged_now;
  logic flagged_before;
  logic flag_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged_now <= 1'b0;
      flagged_before <= 1'b0;
    end else if (capture_step) begin
      flagged_now <= strobe && gen_select && (gen_fail_high || gen_fail_low);
      flagged_before <= flagged_now;
    end
    flag_free <= !flagged_now && !flagged_before;
  end

  // Environment
  a_stream_restart_restarts :
  assert property (restart_stream |-> restart)
  else $error("restart onto a new stream without restart");

  // State against the model
  a_valid_follows_model :
  assert property (captured_valid == valid)
  else $error("captured valid bits %b, expected %b", captured_valid, valid);

  a_runs_follow_model :
  assert property (run_counts == model_runs)
  else $error("run counters differ from the lock rules");

  a_quiet_follows_model :
  assert property (quiet_count == model_quiet)
  else $error("quiet count %0d, expected %0d", quiet_count, model_quiet);

  a_quiet_first_follows_model :
  assert property (quiet_first == leader_first)
  else $error("quiet first bit %b, expected %b", quiet_first, leader_first);

  a_locked_follows_model :
  assert property (locked == model_locked)
  else $error("lock flag %b, expected %b", locked, model_locked);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_offset_follows_model, clk, !rst_n || !reset_seen,
                 locked)
  a_offset_follows_model :
  assert property (locked |-> lock_offset == model_offset)
  else $error("lock offset %0d, expected %0d", lock_offset, model_offset);

  a_loss_follows_model :
  assert property (loss_count == model_loss)
  else $error("loss count %0d, expected %0d", loss_count, model_loss);

  // Lock decision
  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_lock_to_leader, clk, !rst_n || !reset_seen,
                 decided && searched)
  a_lock_to_leader :
  assert property (decided && searched |->
      locked == was_lock_now && (!was_lock_now || lock_offset == was_leader))
  else $error("lock decision differs from the third quiet crossing with a run of at least LOCK_N");

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_lock_after_calm, clk, !rst_n || !reset_seen,
                 decided && searched && locked)
  a_lock_after_calm :
  assert property (decided && searched && locked |-> calm_history == 3'b111)
  else $error("lock after a tie or a second run of 2 or more, calm crossings %b", calm_history);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_lock_same_leader, clk, !rst_n || !reset_seen,
                 decided && searched && locked)
  a_lock_same_leader :
  assert property (decided && searched && locked |-> leader_history == {3{lock_offset}})
  else $error("lock offset %0d did not lead the last three crossings", lock_offset);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_uncounted_clears_runs, clk, !rst_n || !reset_seen,
                 decided && !was_counted)
  a_uncounted_clears_runs :
  assert property (decided && !was_counted |-> run_counts == '0)
  else $error("run counters kept on a crossing that is not counted");

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_stream_restart_keeps_cur, clk,
                 !rst_n || !reset_seen, decided && stream_restarted)
  a_stream_restart_keeps_cur :
  assert property (decided && stream_restarted |-> captured_valid == {2'b00, cur_valid_before})
  else $error("valid bits %b after a restart onto a new stream", captured_valid);

  // Drop and what it clears
  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_rival_drops_lock, clk, !rst_n || !reset_seen,
                 decided && held && was_rivalled)
  a_rival_drops_lock :
  assert property (decided && held && was_rivalled |-> !locked)
  else $error("lock kept while another offset's run reached 7");

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_drop_clears_runs, clk, !rst_n || !reset_seen,
                 decided && held && !locked)
  a_drop_clears_runs :
  assert property (decided && held && !locked |->
      run_counts == '0 && loss_count == '0 && quiet_count == '0)
  else $error("dropped lock left run counters, loss count or quiet count set");

  // Lock and loss state
  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_locked_quiet_zero, clk, !rst_n || !reset_seen,
                 locked)
  a_locked_quiet_zero :
  assert property (locked |-> quiet_count == '0)
  else $error("quiet count %0d during lock", quiet_count);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_locked_loss_below, clk, !rst_n || !reset_seen,
                 decided && locked)
  a_locked_loss_below :
  assert property (decided && locked |-> loss_count < loss_n_used)
  else $error("lock kept with the loss count at LOSS_N");

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_searching_loss_zero, clk, !rst_n || !reset_seen,
                 !locked)
  a_searching_loss_zero :
  assert property (!locked |-> loss_count == '0)
  else $error("loss count nonzero while searching");

  // Cells and the error flag
  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_deliver_rule, clk, !rst_n || !reset_seen,
                 selected && flag_free)
  a_deliver_rule :
  assert property (selected && flag_free |-> deliver == expect_deliver)
  else $error("deliver %b, expected %b", deliver, expect_deliver);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_error_rule, clk, !rst_n || !reset_seen, selected)
  a_error_rule :
  assert property (selected |-> error == (expect_enable && !deliver) && (deliver || cells == '0))
  else $error("error flag or zero cells off the delivery");

  // Every valid word in the window is the same one, which includes the first
  // crossings after reset and those next to a missing strobe
  logic steady;

  assign steady = (!valid[0] || !valid[1] || word_now == word_before) &&
      (!valid[0] || !valid[2] || word_now == word_before2) &&
      (!valid[1] || !valid[2] || word_before == word_before2);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_steady_never_locks, clk, !rst_n || !reset_seen,
                 decide_step && steady && (!locked || restart))
  a_steady_never_locks :
  assert property (decide_step && steady && (!locked || restart) |=> !locked)
  else $error("link locked on a steady pattern");

endmodule

bind mt_link_lock mt_formal_link_lock_checker u_mt_formal_link_lock_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .capture_step  (capture_step),
    .decide_step   (decide_step),
    .select_step   (select_step),
    .strobe        (strobe),
    .source_word   (source_word),
    .gen_select    (gen_select),
    .gen_fail_high (gen_fail_high),
    .gen_fail_low  (gen_fail_low),
    .restart       (restart),
    .restart_stream(restart_stream),
    .enable        (enable),
    .lock_n        (lock_n),
    .loss_n        (loss_n),
    .captured_valid(captured_valid),
    .run_counts    (run_counts),
    .quiet_count   (quiet_count),
    .quiet_first   (quiet_first),
    .lock_offset   (lock_offset),
    .loss_count    (loss_count),
    .cells         (cells),
    .deliver       (deliver),
    .error         (error),
    .locked        (locked)
);
