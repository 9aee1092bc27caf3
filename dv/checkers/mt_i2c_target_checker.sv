// I2C target invariants
`include "mt_antecedent.svh"

module mt_i2c_target_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       i2c_sda_oe,
    input logic [2:0] state_reg,
    input logic [3:0] count_reg,
    input logic       sda_oe_reg,
    input logic       write_valid_reg,
    input logic       read_take_reg,
    input logic [1:0] line_reg,
    input logic [1:0] line_sync,
    input logic [7:0] filter_reg,
    input logic       start_cond,
    input logic       stop_cond
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [2:0] S_WRITE = 3'd4;
  localparam logic [2:0] S_READ = 3'd5;

  // Released while in reset
  `MT_ANTECEDENT(mt_i2c_target_checker, no_drive_in_reset, clk, 1'b0, !rst_n)
  no_drive_in_reset :
  assert property (@(posedge clk) !rst_n |-> !i2c_sda_oe);

  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_reg <= S_READ);

  count_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count_reg <= 4'd9);

  `MT_ANTECEDENT(mt_i2c_target_checker, write_one_cycle, clk, !rst_n || !reset_seen,
                 write_valid_reg)
  write_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_valid_reg |=> !write_valid_reg);

  `MT_ANTECEDENT(mt_i2c_target_checker, read_one_cycle, clk, !rst_n || !reset_seen, read_take_reg)
  read_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_take_reg |=> !read_take_reg);

  write_read_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(write_valid_reg && read_take_reg));

  `MT_ANTECEDENT(mt_i2c_target_checker, write_in_write_state, clk, !rst_n || !reset_seen,
                 write_valid_reg)
  write_in_write_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_valid_reg |-> state_reg == S_WRITE);

  `MT_ANTECEDENT(mt_i2c_target_checker, read_in_read_state, clk, !rst_n || !reset_seen,
                 read_take_reg)
  read_in_read_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_take_reg |-> state_reg == S_READ);

  // A receiving target only drives SDA for its acknowledge
  `MT_ANTECEDENT(mt_i2c_target_checker, drive_only_ack_or_read, clk, !rst_n || !reset_seen,
                 sda_oe_reg)
  drive_only_ack_or_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sda_oe_reg |-> state_reg == S_READ || count_reg >= 4'd8);

  // SDA is only moved while SCL is low, so the target never makes a START or STOP
  `MT_ANTECEDENT(mt_i2c_target_checker, drive_changes_with_scl_low, clk, !rst_n || !reset_seen,
                 sda_oe_reg != $past(sda_oe_reg) && $past(rst_n))
  drive_changes_with_scl_low :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sda_oe_reg != $past(
      sda_oe_reg
  ) && $past(
      rst_n
  ) |-> !$past(
      line_reg[1]
  ));

  start_stop_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(start_cond && stop_cond));

  // The synchronizer samples the pins through reset, so its output is the bus and not a reset
  // value. Every filter stage must take it on each of the two edges after reset, or a bus held
  // low across reset exit turns into a START.
  logic [7:0] seed;

  assign seed = {4{line_sync}};

  `MT_ANTECEDENT(mt_i2c_target_checker, seed_from_bus, clk, !rst_n || !reset_seen, $rose(rst_n))
  seed_from_bus :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      rst_n
  ) |=> filter_reg == $past(
      seed
  ) ##1 filter_reg == $past(
      seed
  ))
  else $error("filter %b after reset, the bus read %b", $sampled(filter_reg), $past(line_sync));

  // A condition acted on within five cycles of reset exit comes from pin edges
  // while the core was in reset, which the target must not take
  localparam int unsigned SETTLE_CYCLES = 5;
  int unsigned cycles_since_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < SETTLE_CYCLES) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  `MT_ANTECEDENT(mt_i2c_target_checker, no_condition_after_reset, clk, !rst_n || !reset_seen,
                 cycles_since_reset < SETTLE_CYCLES)
  no_condition_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cycles_since_reset < SETTLE_CYCLES |-> !start_cond && !stop_cond);

endmodule

bind mt_i2c_target mt_i2c_target_checker u_mt_i2c_target_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .i2c_sda_oe     (i2c_sda_oe),
    .state_reg      (state_reg),
    .count_reg      (count_reg),
    .sda_oe_reg     (sda_oe_reg),
    .write_valid_reg(write_valid_reg),
    .read_take_reg  (read_take_reg),
    .line_reg       (line_reg),
    .line_sync      (line_sync),
    .filter_reg     (filter_reg),
    .start_cond     (start_cond),
    .stop_cond      (stop_cond)
);
