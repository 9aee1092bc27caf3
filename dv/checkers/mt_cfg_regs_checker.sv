// Register write path and frame counter capture invariants
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_cfg_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] phase,
    input logic        window_hold,
    input logic        write_valid,
    input logic        apply_valid,
    input logic        held_valid,
    input logic        read_take,
    input logic [15:0] reg_addr,
    input logic [ 7:0] read_data,
    input logic [79:0] frame_count,
    input logic [39:0] capture_q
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

  // Frame counter reads: the low byte is live, the high byte is the one kept when the low byte
  // was last taken, and only that take changes it
  localparam logic [15:0] FRAME_LOW[`MT_FRAME_COUNTERS] = '{
      `MT_REG_LINK_ERR_FRAMES_LO,
      `MT_REG_ZERO_SUM_FRAMES_LO,
      `MT_REG_TRUNC_FRAMES_LO,
      `MT_REG_STROBE_ERR_FRAMES_LO,
      `MT_REG_CRC_MISMATCH_LO
  };

  for (genvar counter = 0; counter < `MT_FRAME_COUNTERS; counter++) begin : g_frame_counter
    logic [15:0] count;
    logic [ 7:0] kept;
    logic        low_taken;
    logic [15:0] count_before;
    logic [ 7:0] kept_before;

    assign count = frame_count[16*counter+:16];
    assign kept = capture_q[8*counter+:8];
    assign low_taken = read_take && reg_addr == FRAME_LOW[counter];

    // Previous values in flops of our own, because Verilator shares one $past register of a
    // generate-local signal between the iterations of the loop
    always_ff @(posedge clk) begin
      count_before <= count;
      kept_before  <= kept;
    end

    `MT_ANTECEDENT(mt_cfg_regs_checker, low_byte_live, clk, !rst_n || !reset_seen,
                   reg_addr == FRAME_LOW[counter])
    low_byte_live :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        reg_addr == FRAME_LOW[counter] |-> read_data == count[7:0]);

    `MT_ANTECEDENT(mt_cfg_regs_checker, high_byte_kept, clk, !rst_n || !reset_seen,
                   reg_addr == FRAME_LOW[counter] + 16'd1)
    high_byte_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        reg_addr == FRAME_LOW[counter] + 16'd1 |-> read_data == kept);

    `MT_ANTECEDENT(mt_cfg_regs_checker, high_byte_taken_with_low, clk, !rst_n || !reset_seen,
                   low_taken)
    high_byte_taken_with_low :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        low_taken |=> kept == count_before[15:8])
    else $error("frame counter %0d kept %02h, the count was %04h", counter, $sampled(kept),
                $sampled(count_before));

    `MT_ANTECEDENT(mt_cfg_regs_checker, high_byte_only_on_take, clk, !rst_n || !reset_seen,
                   !low_taken)
    high_byte_only_on_take :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !low_taken |=> kept == kept_before);
  end

endmodule

bind mt_cfg_regs mt_cfg_regs_checker u_mt_cfg_regs_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .window_hold(window_hold),
    .write_valid(write_valid),
    .apply_valid(apply_valid),
    .held_valid (held_valid),
    .read_take  (read_take),
    .reg_addr   (reg_addr),
    .read_data  (read_data),
    .frame_count(frame_count),
    .capture_q  (capture_q)
);
