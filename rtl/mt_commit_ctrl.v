// Commit machine: arm and cancel, the target crossing and the status bits, all triplicated.
// The target is latched at the arm and compared with the next crossing number one cycle ahead,
// so at a token's cycle 0 the fire decision is a few gates from tok_valid[0]. The window spans
// the fire cycle and the commit token's positions 1 to 57, the last of which copies the pack group.
`include "mt_defs.vh"

module mt_commit_ctrl (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           token_start,
    input  wire                           tok_crossing_reset,
    input  wire [         `MT_CNUM_W-1:0] cnum_next,
    input  wire                           window_hold,
    input  wire                           pack_loaded,
    input  wire                           check_ok,
    input  wire                           ctrl_write,
    input  wire                           target_lo_write,
    input  wire                           target_hi_write,
    input  wire [     `MT_REGISTER_W-1:0] write_data,
    output wire                           commit_fire,
    output wire [`MT_COMMIT_STATUS_W-1:0] commit_status,
    output wire [         `MT_CNUM_W-1:0] commit_target,
    output wire                           upset
);

  localparam CNUM_W = `MT_CNUM_W;
  localparam BYTE_W = `MT_REGISTER_W;
  localparam [CNUM_W-1:0] TARGET_LIMIT = `MT_CROSSINGS;
  localparam STICKY_W = `MT_STATUS_REJECTED_CHECK - `MT_STATUS_DONE + 1;
  localparam MATCH_W = 2;

  // Sticky status bits
  localparam DONE = 0;
  localparam CANCELLED = 1;
  localparam REJECTED_TARGET = 2;
  localparam REJECTED_CHECK = 3;

  wire [  CNUM_W-1:0] target_reg;
  wire [  CNUM_W-1:0] target_next;
  wire                armed_reg;
  reg                 armed_next;
  wire [  CNUM_W-1:0] armed_target_reg;
  wire [  CNUM_W-1:0] armed_target_next;
  wire [STICKY_W-1:0] sticky_reg;
  reg  [STICKY_W-1:0] sticky_next;
  wire [ MATCH_W-1:0] match_reg;
  wire [ MATCH_W-1:0] match_next;

  wire                arm;
  wire                cancel;
  wire                target_bad;
  wire                target_hit;
  wire                reject_check;

  // COMMIT_TARGET
  assign target_next = {
    target_hi_write ? write_data[CNUM_W-BYTE_W-1:0] : target_reg[CNUM_W-1:BYTE_W],
    target_lo_write ? write_data : target_reg[BYTE_W-1:0]
  };

  // Arm and cancel together act as a cancel
  assign arm = ctrl_write & write_data[`MT_COMMIT_ARM] & ~write_data[`MT_COMMIT_CANCEL];
  assign cancel = ctrl_write & write_data[`MT_COMMIT_CANCEL];
  assign target_bad = (target_reg >= TARGET_LIMIT);

  // Target compares, one cycle ahead of the token
  assign match_next = {armed_target_reg == {CNUM_W{1'b0}}, armed_target_reg == cnum_next};

  assign target_hit = token_start & armed_reg & (tok_crossing_reset ? match_reg[1] : match_reg[0]);
  assign commit_fire = target_hit & check_ok;
  assign reject_check = target_hit & ~check_ok;

  assign armed_target_next = arm ? target_reg : armed_target_reg;

  always @* begin
    armed_next  = armed_reg;
    sticky_next = sticky_reg;
    if (arm) begin
      armed_next = ~target_bad;
      sticky_next = {STICKY_W{1'b0}};
      sticky_next[REJECTED_TARGET] = target_bad;
    end else if (cancel) begin
      armed_next = 1'b0;
      sticky_next[CANCELLED] = sticky_reg[CANCELLED] | armed_reg;
    end else begin
      if (target_hit) begin
        armed_next = 1'b0;
      end
      if (reject_check) begin
        sticky_next[REJECTED_CHECK] = 1'b1;
      end
      if (pack_loaded) begin
        sticky_next[DONE] = 1'b1;
      end
    end
  end

  // State
  wire target_mismatch;
  wire armed_mismatch;
  wire armed_target_mismatch;
  wire sticky_mismatch;
  wire match_mismatch;

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_target (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (target_next),
      .q       (target_reg),
      .mismatch(target_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_armed (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (armed_next),
      .q       (armed_reg),
      .mismatch(armed_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_armed_target (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (armed_target_next),
      .q       (armed_target_reg),
      .mismatch(armed_target_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(STICKY_W)
  ) u_sticky (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (sticky_next),
      .q       (sticky_reg),
      .mismatch(sticky_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(MATCH_W)
  ) u_match (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (match_next),
      .q       (match_reg),
      .mismatch(match_mismatch)
  );

  // COMMIT_STATUS
  assign commit_status[`MT_STATUS_ARMED] = armed_reg;
  assign commit_status[`MT_STATUS_DONE] = sticky_reg[DONE];
  assign commit_status[`MT_STATUS_CANCELLED] = sticky_reg[CANCELLED];
  assign commit_status[`MT_STATUS_REJECTED_TARGET] = sticky_reg[REJECTED_TARGET];
  assign commit_status[`MT_STATUS_REJECTED_CHECK] = sticky_reg[REJECTED_CHECK];
  assign commit_status[`MT_STATUS_WINDOW] = commit_fire | window_hold;

  assign commit_target = target_reg;
  assign upset = target_mismatch | armed_mismatch | armed_target_mismatch | sticky_mismatch |
      match_mismatch;

endmodule
