`include "mt_defs.vh"
`include "mt_antecedent.svh"

// Invariants of the link aligner
module mt_link_aligner_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                   `MT_L:0] tok_valid,
    input logic                              align_restart,
    input logic [          `MT_IN_LINKS-1:0] pattern_restart_link,
    input logic [          `MT_IN_LINKS-1:0] cfg_link_enable,
    input logic [             `MT_RUN_W-1:0] cfg_lock_n,
    input logic [            `MT_LOSS_W-1:0] cfg_loss_n,
    input logic [  `MT_CELLS*`MT_CODE_W-1:0] cell_code,
    input logic [          `MT_IN_LINKS-1:0] link_deliver,
    input logic [          `MT_IN_LINKS-1:0] link_error,
    input logic [`MT_IN_LINKS*`MT_TAG_W-1:0] link_tag,
    input logic [          `MT_IN_LINKS-1:0] link_locked
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int LINKS = `MT_IN_LINKS;
  localparam int CELLS_W = `MT_CELLS_PER_LINK * `MT_CODE_W;
  localparam int OFFSETS = `MT_OFFSETS;
  localparam int RUN_W = `MT_RUN_W;
  localparam int QUIET_W = 2;
  localparam logic [RUN_W-1:0] RUN_LONG = 2;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic [QUIET_W-1:0] QUIET_MAX = '1;
  localparam logic [QUIET_W-1:0] QUIET_BEFORE_LOCK = QUIET_MAX - 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // Environment
  `MT_ANTECEDENT(mt_link_aligner_checker, a_restart_at_decision, clk, !rst_n || !reset_seen,
                 align_restart)
  a_restart_at_decision :
  assert property (align_restart |-> tok_valid[`MT_TP_ALIGN_CFG])
  else $error("align_restart outside token position 2");

  // Outputs move only when a crossing's result is loaded
  `MT_ANTECEDENT(mt_link_aligner_checker, a_outputs_hold, clk, !rst_n || !reset_seen,
                 !tok_valid[`MT_TP_CELLS])
  a_outputs_hold :
  assert property (!tok_valid[`MT_TP_CELLS] |-> $stable(
      {cell_code, link_deliver, link_error, link_tag}
  ))
  else $error("aligner outputs changed outside token position 4");

  `MT_ANTECEDENT(mt_link_aligner_checker, a_locked_moves_at_decision, clk, !rst_n || !reset_seen,
                 !tok_valid[`MT_TP_ALIGN_CFG+1])
  a_locked_moves_at_decision :
  assert property (!tok_valid[`MT_TP_ALIGN_CFG+1] |-> $stable(link_locked))
  else $error("link_locked changed outside the lock decision");

  for (genvar link = 0; link < LINKS; link++) begin : g_check
    logic                     deliver;
    logic                     error;
    logic                     enable;
    logic                     locked;
    logic [      CELLS_W-1:0] cells;
    logic [ `MT_OFFSET_W-1:0] offset;
    logic [   `MT_LOSS_W-1:0] loss;
    logic [OFFSETS*RUN_W-1:0] runs;

    assign deliver = link_deliver[link];
    assign error   = link_error[link];
    assign enable  = cfg_link_enable[link];
    assign locked  = link_locked[link];
    assign cells   = cell_code[link*CELLS_W+:CELLS_W];
    assign offset  = g_link[link].u_lock.lock_offset;
    assign loss    = g_link[link].u_lock.loss_count;
    assign runs    = g_link[link].u_lock.run_counts;

    // Delivery and the error flag
    `MT_ANTECEDENT(mt_link_aligner_checker, a_deliver_needs_lock, clk, !rst_n || !reset_seen,
                   tok_valid[`MT_TP_CELLS] && deliver)
    a_deliver_needs_lock :
    assert property (tok_valid[`MT_TP_CELLS] && deliver |-> locked && enable)
    else $error("link %0d delivers while unlocked or disabled", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_error_rule, clk, !rst_n || !reset_seen,
                   tok_valid[`MT_TP_CELLS])
    a_error_rule :
    assert property (tok_valid[`MT_TP_CELLS] |-> error == (enable && !deliver))
    else $error("link %0d error flag is not enabled and not delivering", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_disabled_silent, clk, !rst_n || !reset_seen,
                   tok_valid[`MT_TP_CELLS] && !enable)
    a_disabled_silent :
    assert property (tok_valid[`MT_TP_CELLS] && !enable |-> !deliver && !error)
    else $error("disabled link %0d delivers or flags", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_cells_zero, clk, !rst_n || !reset_seen, !deliver)
    a_cells_zero :
    assert property (!deliver |-> cells == '0)
    else $error("link %0d gives nonzero cells without delivering", link);

    // Lock state
    // We keep the previous values in our own flops rather than use $past,
    // which one of our simulators samples a cycle late for these internal
    // signals.
    logic [`MT_OFFSET_W-1:0] offset_before;
    logic                    locked_before;
    logic                    decided;
    logic [     QUIET_W-1:0] quiet;

    assign quiet = g_link[link].u_lock.quiet_count;

    always_ff @(posedge clk) begin
      offset_before <= offset;
      locked_before <= locked;
      decided       <= tok_valid[`MT_TP_ALIGN_CFG];
    end

    `MT_ANTECEDENT(mt_link_aligner_checker, a_offset_moves_on_lock, clk, !rst_n || !reset_seen,
                   offset != offset_before)
    a_offset_moves_on_lock :
    assert property (offset != offset_before |-> decided && locked && !locked_before)
    else $error("link %0d lock offset changed outside a new lock", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_quiet_zero_while_locked, clk, !rst_n || !reset_seen,
                   locked)
    a_quiet_zero_while_locked :
    assert property (locked |-> quiet == '0)
    else $error("link %0d quiet count nonzero during lock", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_loss_zero_while_searching, clk, !rst_n || !reset_seen,
                   !locked)
    a_loss_zero_while_searching :
    assert property (!locked |-> loss == '0)
    else $error("link %0d loss count nonzero while searching", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_loss_below_limit, clk, !rst_n || !reset_seen,
                   tok_valid[`MT_TP_ALIGN_CFG+1] && locked)
    a_loss_below_limit :
    assert property (tok_valid[`MT_TP_ALIGN_CFG+1] && locked |-> loss == '0 || loss < cfg_loss_n)
    else $error("link %0d kept its lock with the loss count at LOSS_N", link);

    // Decision
    // We step the runs and the quiet count from the unit's qualify register
    // and find the leader with a scan of our own, apart from the unit's trees.
    logic [      OFFSETS-1:0] qualified;
    logic [              2:0] valid;
    logic                     stream;
    logic                     restart;
    logic                     counted;
    logic                     searching;
    logic [        RUN_W-1:0] run_from;
    logic [OFFSETS*RUN_W-1:0] runs_updated;
    logic [        RUN_W-1:0] best;
    logic [ `MT_OFFSET_W-1:0] leader;
    logic [   `MT_OFFSET_W:0] leaders;
    logic [   `MT_OFFSET_W:0] long_runs;
    logic                     tied;
    logic                     second_run;
    logic                     calm;
    logic [ `MT_OFFSET_W-1:0] quiet_by;
    logic                     same_leader;
    logic [      QUIET_W-1:0] quiet_from;
    logic [      QUIET_W-1:0] quiet_step;
    logic [      QUIET_W-1:0] quiet_updated;
    logic                     lock_due;
    logic                     follower;
    logic                     loss_full;

    assign qualified = g_link[link].u_lock.qualify_reg;
    assign valid     = g_link[link].u_lock.captured_valid;
    assign stream    = pattern_restart_link[link];
    assign restart   = align_restart || stream;
    assign counted   = valid == 3'b111 && !stream;
    assign searching = !locked || restart;

    always_comb begin
      for (int index = 0; index < OFFSETS; index++) begin
        run_from = restart ? '0 : runs[index*RUN_W+:RUN_W];
        runs_updated[index*RUN_W+:RUN_W] = !counted || !qualified[index] ? '0 :
            run_from == RUN_MAX ? RUN_MAX : run_from + 1'b1;
      end
      best = '0;
      for (int index = 0; index < OFFSETS; index++) begin
        if (runs_updated[index*RUN_W+:RUN_W] > best) best = runs_updated[index*RUN_W+:RUN_W];
      end
      leader    = '0;
      leaders   = '0;
      long_runs = '0;
      follower  = 1'b0;
      for (int index = 0; index < OFFSETS; index++) begin
        if (runs_updated[index*RUN_W+:RUN_W] == best) begin
          leader  = `MT_OFFSET_W'(index);
          leaders = leaders + 1'b1;
        end
        if (runs_updated[index*RUN_W+:RUN_W] >= RUN_LONG) long_runs = long_runs + 1'b1;
        if (runs_updated[index*RUN_W+:RUN_W] == RUN_MAX && `MT_OFFSET_W'(index) != offset)
          follower = 1'b1;
      end
    end

    assign tied          = leaders > 1 && best != '0;
    assign second_run    = long_runs > 1;
    assign calm          = leaders == 1 && !second_run;
    assign quiet_from    = restart ? '0 : quiet;
    assign same_leader   = quiet_from != '0 && leader == quiet_by;
    assign quiet_step    = quiet_from == QUIET_MAX ? QUIET_MAX : quiet_from + 1'b1;
    assign quiet_updated = !calm ? '0 : same_leader ? quiet_step : QUIET_W'(1);
    assign lock_due      = quiet_updated == QUIET_MAX && best >= cfg_lock_n;
    assign loss_full     = !qualified[offset] && {1'b0, loss} + 1'b1 >= {1'b0, cfg_loss_n};

    // Leader of the last crossing, kept only when it was calm
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quiet_by <= '0;
      end else if (tok_valid[`MT_TP_ALIGN_CFG]) begin
        quiet_by <= calm ? leader : '0;
      end
    end

    // Decision inputs kept for the check in the cycle after
    logic                     searched;
    logic                     held;
    logic                     was_lock_due;
    logic [ `MT_OFFSET_W-1:0] was_leader;
    logic                     was_tied;
    logic                     was_second_run;
    logic [      QUIET_W-1:0] was_quiet_updated;
    logic [OFFSETS*RUN_W-1:0] was_runs_updated;
    logic                     was_drop_due;
    logic                     was_follower;
    logic                     was_counted;
    logic                     stream_restarted;
    logic                     cur_valid_before;

    always_ff @(posedge clk) begin
      searched          <= tok_valid[`MT_TP_ALIGN_CFG] && searching;
      held              <= tok_valid[`MT_TP_ALIGN_CFG] && !searching;
      was_lock_due      <= lock_due;
      was_leader        <= leader;
      was_tied          <= tied;
      was_second_run    <= second_run;
      was_quiet_updated <= quiet_updated;
      was_runs_updated  <= runs_updated;
      was_drop_due      <= !searching && (follower || loss_full);
      was_follower      <= follower;
      was_counted       <= counted;
      stream_restarted  <= tok_valid[`MT_TP_ALIGN_CFG] && stream;
      cur_valid_before  <= valid[0];
    end

    // Lock
    `MT_ANTECEDENT(mt_link_aligner_checker, a_lock_to_leader, clk, !rst_n || !reset_seen, searched)
    a_lock_to_leader :
    assert property (searched |-> locked == was_lock_due && (!was_lock_due || offset == was_leader))
    else $error("link %0d lock decision differs from the quiet count and LOCK_N rule", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_tie_stays_unlocked, clk, !rst_n || !reset_seen,
                   searched && was_tied)
    a_tie_stays_unlocked :
    assert property (searched && was_tied |-> !locked)
    else $error("link %0d locked while two offsets shared the highest run", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_second_run_stays_unlocked, clk, !rst_n || !reset_seen,
                   searched && was_second_run)
    a_second_run_stays_unlocked :
    assert property (searched && was_second_run |-> !locked)
    else $error("link %0d locked while two offsets had runs of 2 or more", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_quiet_count, clk, !rst_n || !reset_seen,
                   searched && !locked)
    a_quiet_count :
    assert property (searched && !locked |-> quiet == was_quiet_updated)
    else $error("link %0d quiet count does not count the quiet crossings in a row", link);

    // The unit marks a quiet crossing whose leader has a run of 1
    logic quiet_first;

    assign quiet_first = g_link[link].u_lock.quiet_first;

    a_quiet_first :
    assert property (quiet_first == (quiet != '0 && runs[quiet_by*RUN_W+:RUN_W] == RUN_W'(1)))
    else $error("link %0d quiet first bit does not match the run of the last quiet leader", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_lock_clears_counts, clk, !rst_n || !reset_seen,
                   searched && locked)
    a_lock_clears_counts :
    assert property (searched && locked |-> loss == '0 && quiet == '0 && runs == was_runs_updated)
    else $error("link %0d lock kept its loss or quiet count, or cleared its runs", link);

    // Runs and drop
    `MT_ANTECEDENT(mt_link_aligner_checker, a_runs_count, clk, !rst_n || !reset_seen,
                   decided && !was_drop_due)
    a_runs_count :
    assert property (decided && !was_drop_due |-> runs == was_runs_updated)
    else $error("link %0d run counters do not follow the qualifying offsets", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_runs_only_counted, clk, !rst_n || !reset_seen,
                   decided && !was_counted)
    a_runs_only_counted :
    assert property (decided && !was_counted |-> runs == '0)
    else $error("link %0d counted a crossing without three valid words", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_drop_rule, clk, !rst_n || !reset_seen, held)
    a_drop_rule :
    assert property (held |-> locked == !was_drop_due)
    else $error("link %0d lock kept or dropped against LOSS_N and the second follower", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_drop_clears_runs, clk, !rst_n || !reset_seen,
                   held && !locked)
    a_drop_clears_runs :
    assert property (held && !locked |-> runs == '0)
    else $error("link %0d dropped its lock and kept a run", link);

    `MT_ANTECEDENT(mt_link_aligner_checker, a_stream_restart_keeps_cur, clk, !rst_n || !reset_seen,
                   stream_restarted)
    a_stream_restart_keeps_cur :
    assert property (stream_restarted |-> valid == {2'b00, cur_valid_before})
    else $error("link %0d kept old valid bits through a restart onto a new stream", link);

    c_lock :
    cover property (!locked ##1 locked);
    c_quiet_broken :
    cover property (tok_valid[`MT_TP_ALIGN_CFG] && !locked && !restart && quiet == QUIET_BEFORE_LOCK
                    && quiet_updated == '0);
    c_new_leader :
    cover property (tok_valid[`MT_TP_ALIGN_CFG] && !locked && !restart && quiet != '0 && calm &&
                    leader != quiet_by);
    c_new_leader_run_two :
    cover property (tok_valid[`MT_TP_ALIGN_CFG] && !locked && !restart && quiet != '0 && calm &&
                    leader != quiet_by && best == RUN_LONG);
    c_drop :
    cover property (locked ##1 !locked);
    c_follower_drop :
    cover property (held && was_follower && !locked);
    c_deliver :
    cover property (tok_valid[`MT_TP_CELLS] && deliver);
    c_locked_fail :
    cover property (tok_valid[`MT_TP_CELLS] && locked && enable && error);
  end

endmodule

bind mt_link_aligner mt_link_aligner_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tok_valid           (tok_valid),
    .align_restart       (align_restart),
    .pattern_restart_link(pattern_restart_link),
    .cfg_link_enable     (cfg_link_enable),
    .cfg_lock_n          (cfg_lock_n),
    .cfg_loss_n          (cfg_loss_n),
    .cell_code           (cell_code),
    .link_deliver        (link_deliver),
    .link_error          (link_error),
    .link_tag            (link_tag),
    .link_locked         (link_locked)
);
