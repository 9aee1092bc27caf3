// Commit machine invariants
`include "mt_antecedent.svh"

module mt_commit_ctrl_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        token_start,
    input logic        window_hold,
    input logic        pack_loaded,
    input logic        check_ok,
    input logic        ctrl_write,
    input logic        target_lo_write,
    input logic        target_hi_write,
    input logic        armed_reg,
    input logic [11:0] armed_target_reg,
    input logic        commit_fire,
    input logic [ 5:0] commit_status
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int CROSSINGS = 3564;

  `MT_ANTECEDENT(mt_commit_ctrl_checker, fire_needs_arm_and_check, clk, !rst_n || !reset_seen,
                 commit_fire)
  fire_needs_arm_and_check :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_fire |-> token_start && armed_reg && check_ok);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, one_window_at_a_time, clk, !rst_n || !reset_seen,
                 commit_fire)
  one_window_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_fire |-> !window_hold);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, fire_disarms, clk, !rst_n || !reset_seen, commit_fire)
  fire_disarms :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_fire |=> !armed_reg);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, no_arm_in_window, clk, !rst_n || !reset_seen, window_hold)
  no_arm_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) window_hold |-> !armed_reg);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, ctrl_write_outside_window, clk, !rst_n || !reset_seen,
                 ctrl_write)
  ctrl_write_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ctrl_write |-> !window_hold && !token_start);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, target_lo_write_outside_window, clk,
                 !rst_n || !reset_seen, target_lo_write)
  target_lo_write_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) target_lo_write |-> !window_hold && !token_start);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, target_hi_write_outside_window, clk,
                 !rst_n || !reset_seen, target_hi_write)
  target_hi_write_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) target_hi_write |-> !window_hold && !token_start);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, armed_target_in_range, clk, !rst_n || !reset_seen,
                 armed_reg)
  armed_target_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) armed_reg |-> armed_target_reg < CROSSINGS);

  `MT_ANTECEDENT(mt_commit_ctrl_checker, done_after_pack, clk, !rst_n || !reset_seen, pack_loaded)
  done_after_pack :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pack_loaded |=> commit_status[1]);

  window_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_status[5] == (commit_fire || window_hold));

  `MT_ANTECEDENT(mt_commit_ctrl_checker, rejected_target_not_armed, clk, !rst_n || !reset_seen,
                 $rose(commit_status[3]))
  rejected_target_not_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      commit_status[3]
  ) |-> !armed_reg);

endmodule

bind mt_commit_ctrl mt_commit_ctrl_checker u_mt_commit_ctrl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .token_start     (token_start),
    .window_hold     (window_hold),
    .pack_loaded     (pack_loaded),
    .check_ok        (check_ok),
    .ctrl_write      (ctrl_write),
    .target_lo_write (target_lo_write),
    .target_hi_write (target_hi_write),
    .armed_reg       (armed_reg),
    .armed_target_reg(armed_target_reg),
    .commit_fire     (commit_fire),
    .commit_status   (commit_status)
);
