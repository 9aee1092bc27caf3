// Time base invariants: token spacing, the shifting line and per-position flags
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_time_base_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_link_strobe,
    input logic [`MT_FCMD_W-1:0] s_fast_cmd,
    input logic                  commit_fire,
    input logic [       `MT_L:0] tok_valid,
    input logic [       `MT_L:0] tok_commit,
    input logic                  tok_crossing_reset,
    input logic [`MT_CNUM_W-1:0] cnum_next,
    input logic                  align_restart,
    input logic                  pack_strobe_err,
    input logic                  pack_link_err,
    input logic                  pack_train,
    input logic [`MT_CNUM_W-1:0] crossing_number,
    input logic [           3:0] phase,
    input logic                  phase_locked,
    input logic                  ev_strobe_err,
    input logic                  ev_fcmd_invalid,
    input logic                  ev_off_wrap,
    input logic                  ev_tag_mismatch
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int SETTLE_W = 5;
  localparam logic [3:0] LAST_PHASE = 4'(SLOT - 1);
  localparam logic [SETTLE_W-1:0] SETTLE_MIN = SETTLE_W'(SLOT - 2);

  // cycles since the phase last jumped
  logic                past_run;
  logic [         3:0] past_phase;
  logic                past_locked;
  logic [SETTLE_W-1:0] settle;
  logic                phase_jump;

  assign phase_jump = phase_locked && past_run &&
      (!past_locked || (phase == 4'd1 && past_phase != 4'd0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_run <= 1'b0;
      past_phase <= 4'd0;
      past_locked <= 1'b0;
      settle <= '0;
    end else begin
      past_run <= 1'b1;
      past_phase <= phase;
      past_locked <= phase_locked;
      if (phase_jump || !phase_locked) begin
        settle <= '0;
      end else if (settle != '1) begin
        settle <= settle + 1'b1;
      end
    end
  end

  // token spacing and phase
  `MT_ANTECEDENT(mt_time_base_checker, a_spacing, clk, !rst_n || !reset_seen, tok_valid[0])
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[0] |=> !tok_valid[0] [* SLOT - 1]);

  `MT_ANTECEDENT(mt_time_base_checker, a_start_phase, clk, !rst_n || !reset_seen, tok_valid[0])
  a_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[0] |-> phase == 4'd0 && phase_locked);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) phase <= LAST_PHASE);

  `MT_ANTECEDENT(mt_time_base_checker, a_lock_kept, clk, !rst_n || !reset_seen,
                 past_run && past_locked)
  a_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) past_run && past_locked |-> phase_locked);

  `MT_ANTECEDENT(mt_time_base_checker, a_phase_steps, clk, !rst_n || !reset_seen,
                 past_run && !phase_jump)
  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      past_run && !phase_jump |-> phase == (past_phase == LAST_PHASE ? 4'd0 : past_phase + 4'd1));

  // settle counts from the cycle after the jump, so the first token of the new
  // rhythm sits at position 0 when settle reaches 11
  `MT_ANTECEDENT(mt_time_base_checker, a_one_in_window, clk, !rst_n || !reset_seen,
                 phase_locked && !phase_jump && settle >= SETTLE_MIN)
  a_one_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      phase_locked && !phase_jump && settle >= SETTLE_MIN |-> $onehot(
      tok_valid[SLOT-1:0]
  ));

  // the line only shifts
  for (genvar pos = 1; pos <= L; pos++) begin : g_shift
    `MT_ANTECEDENT(mt_time_base_checker, a_shift, clk, !rst_n || !reset_seen, past_run)
    a_shift :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) past_run |-> tok_valid[pos] == $past(
        tok_valid[pos-1]
    ));
  end

  a_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (tok_commit & ~tok_valid) == '0);

  a_commit_fire :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_commit[0] == (tok_valid[0] && commit_fire));

  // flags only at their token positions
  `MT_ANTECEDENT(mt_time_base_checker, a_restart_valid, clk, !rst_n || !reset_seen, align_restart)
  a_restart_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) align_restart |-> tok_valid[2]);

  `MT_ANTECEDENT(mt_time_base_checker, a_pack_strobe_err_valid, clk, !rst_n || !reset_seen,
                 pack_strobe_err)
  a_pack_strobe_err_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pack_strobe_err |-> tok_valid[`MT_TP_PACK]);

  `MT_ANTECEDENT(mt_time_base_checker, a_pack_link_err_valid, clk, !rst_n || !reset_seen,
                 pack_link_err)
  a_pack_link_err_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pack_link_err |-> tok_valid[`MT_TP_PACK]);

  `MT_ANTECEDENT(mt_time_base_checker, a_pack_train_valid, clk, !rst_n || !reset_seen, pack_train)
  a_pack_train_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pack_train |-> tok_valid[`MT_TP_PACK]);

  // events
  `MT_ANTECEDENT(mt_time_base_checker, a_crossing_reset, clk, !rst_n || !reset_seen,
                 tok_crossing_reset)
  a_crossing_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_crossing_reset |-> tok_valid[0] && s_link_strobe &&
          s_fast_cmd == `MT_FCMD_CROSSING_RESET);

  `MT_ANTECEDENT(mt_time_base_checker, a_fcmd_invalid, clk, !rst_n || !reset_seen, ev_fcmd_invalid)
  a_fcmd_invalid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ev_fcmd_invalid |-> tok_valid[0] && s_link_strobe);

  `MT_ANTECEDENT(mt_time_base_checker, a_off_wrap, clk, !rst_n || !reset_seen, ev_off_wrap)
  a_off_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ev_off_wrap |-> tok_crossing_reset);

  `MT_ANTECEDENT(mt_time_base_checker, a_tag_mismatch, clk, !rst_n || !reset_seen, ev_tag_mismatch)
  a_tag_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ev_tag_mismatch |-> tok_valid[`MT_TP_CELLS]);

  a_strobe_err :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ev_strobe_err == (phase_locked && (tok_valid[0] ? !s_link_strobe : s_link_strobe)));

  // crossing numbers
  a_cnum_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cnum_next < `MT_CROSSINGS && crossing_number < `MT_CROSSINGS);

  `MT_ANTECEDENT(mt_time_base_checker, a_cnum_next_stable, clk, !rst_n || !reset_seen,
                 past_run && phase != 4'd1)
  a_cnum_next_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      past_run && phase != 4'd1 |-> cnum_next == $past(
      cnum_next
  ));

endmodule

bind mt_time_base mt_time_base_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_link_strobe     (s_link_strobe),
    .s_fast_cmd        (s_fast_cmd),
    .commit_fire       (commit_fire),
    .tok_valid         (tok_valid),
    .tok_commit        (tok_commit),
    .tok_crossing_reset(tok_crossing_reset),
    .cnum_next         (cnum_next),
    .align_restart     (align_restart),
    .pack_strobe_err   (pack_strobe_err),
    .pack_link_err     (pack_link_err),
    .pack_train        (pack_train),
    .crossing_number   (crossing_number),
    .phase             (phase),
    .phase_locked      (phase_locked),
    .ev_strobe_err     (ev_strobe_err),
    .ev_fcmd_invalid   (ev_fcmd_invalid),
    .ev_off_wrap       (ev_off_wrap),
    .ev_tag_mismatch   (ev_tag_mismatch)
);
