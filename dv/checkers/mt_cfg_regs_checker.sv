// Register write path invariants
`include "mt_antecedent.svh"

module mt_cfg_regs_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] phase,
    input logic       window_hold,
    input logic       write_valid,
    input logic       apply_valid,
    input logic       held_valid
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  `MT_ANTECEDENT(mt_cfg_regs_checker, writes_in_phase, clk, !rst_n || !reset_seen, apply_valid)
  writes_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apply_valid |-> phase >= 4'd3 && phase <= 4'd9);

  `MT_ANTECEDENT(mt_cfg_regs_checker, writes_outside_window, clk, !rst_n || !reset_seen,
                 apply_valid)
  writes_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apply_valid |-> !window_hold);

  // The I2C timing leaves room for one waiting write only
  one_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(held_valid && write_valid && !apply_valid));

  `MT_ANTECEDENT(mt_cfg_regs_checker, held_write_goes_first, clk, !rst_n || !reset_seen,
                 held_valid && apply_valid)
  held_write_goes_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_valid && apply_valid |=> !held_valid || $past(
      write_valid
  ));

endmodule

bind mt_cfg_regs mt_cfg_regs_checker u_mt_cfg_regs_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .window_hold(window_hold),
    .write_valid(write_valid),
    .apply_valid(apply_valid),
    .held_valid (held_valid)
);
