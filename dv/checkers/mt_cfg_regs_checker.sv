// Register write path, field table read-back and frame counter capture invariants
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_cfg_regs_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                       3:0] phase,
    input logic                              window_hold,
    input logic                              write_valid,
    input logic                              apply_valid,
    input logic                              held_valid,
    input logic                              read_take,
    input logic [                      15:0] reg_addr,
    input logic [                       7:0] read_data,
    input logic [                      79:0] frame_count,
    input logic [                      39:0] capture_q,
    input logic [`MT_FIELDS*`MT_START_W-1:0] shadow_field_start,
    input logic [            `MT_FIELDS-1:0] shadow_field_enable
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

  `MT_ANTECEDENT(mt_cfg_regs_checker, revision_read, clk, !rst_n || !reset_seen,
                 reg_addr == `MT_REG_REVISION)
  revision_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reg_addr == `MT_REG_REVISION |-> read_data == `MT_REVISION_VALUE);

  // Field table entries read back as start 7:0 in the low byte, start bit 8 and the enable in
  // bits 0 and 7 of the high byte, and 0 elsewhere. Kinds 7 and 8 sit behind AUTO_MAX_CELLS.
  function automatic logic [15:0] field_entry_address(int kind);
    case (kind)
      `MT_FIELD_CRC: return `MT_REG_CRC_FIELD;
      `MT_FIELD_REPORT: return `MT_REG_REPORT_FIELD;
      default: return 16'(`MT_REG_FIELD_BASE + 2 * kind);
    endcase
  endfunction

  logic       entry_addressed;
  logic [7:0] entry_expected;

  always_comb begin
    entry_addressed = 1'b0;
    entry_expected  = '0;
    for (int kind = 0; kind < `MT_FIELDS; kind++) begin
      if (reg_addr == field_entry_address(kind)) begin
        entry_addressed = 1'b1;
        entry_expected  = shadow_field_start[`MT_START_W*kind+:8];
      end else if (reg_addr == field_entry_address(kind) + 16'd1) begin
        entry_addressed = 1'b1;
        entry_expected = {
          shadow_field_enable[kind], 6'b0, shadow_field_start[`MT_START_W*kind+`MT_START_W-1]
        };
      end
    end
  end

  `MT_ANTECEDENT(mt_cfg_regs_checker, field_entry_read, clk, !rst_n || !reset_seen, entry_addressed)
  field_entry_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      entry_addressed |-> read_data == entry_expected)
  else
    $error(
        "field table byte %04h reads %02h, the shadow entry gives %02h",
        reg_addr,
        read_data,
        entry_expected
    );

  // Frame counter reads: the low byte is live, the high byte is the one kept when the low byte
  // was last taken, and only that take changes it

  // Previous values in flops of our own outside the loop, because Verilator shares one $past
  // register, and one flop, of a generate-local signal between the iterations of the loop
  logic [79:0] frame_count_before;
  logic [39:0] capture_before;

  always_ff @(posedge clk) begin
    frame_count_before <= frame_count;
    capture_before     <= capture_q;
  end

  // Address decode of each counter's two bytes, outside the loop as well: a localparam of the
  // genvar inside it gave Verilator counter 0's address in every iteration. The low bytes sit two
  // addresses apart from LINK_ERR_FRAMES_LO up.
  logic [`MT_FRAME_COUNTERS-1:0] low_addressed;
  logic [`MT_FRAME_COUNTERS-1:0] high_addressed;

  always_comb begin
    for (int counter = 0; counter < `MT_FRAME_COUNTERS; counter++) begin
      low_addressed[counter]  = reg_addr == 16'(`MT_REG_LINK_ERR_FRAMES_LO + 2 * counter);
      high_addressed[counter] = reg_addr == 16'(`MT_REG_LINK_ERR_FRAMES_LO + 2 * counter + 1);
    end
  end

  for (genvar counter = 0; counter < `MT_FRAME_COUNTERS; counter++) begin : g_frame_counter
    `MT_ANTECEDENT(mt_cfg_regs_checker, low_byte_live, clk, !rst_n || !reset_seen,
                   low_addressed[counter])
    low_byte_live :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        low_addressed[counter] |-> read_data == frame_count[16*counter+:8]);

    `MT_ANTECEDENT(mt_cfg_regs_checker, high_byte_kept, clk, !rst_n || !reset_seen,
                   high_addressed[counter])
    high_byte_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        high_addressed[counter] |-> read_data == capture_q[8*counter+:8]);

    `MT_ANTECEDENT(mt_cfg_regs_checker, high_byte_taken_with_low, clk, !rst_n || !reset_seen,
                   read_take && low_addressed[counter])
    high_byte_taken_with_low :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        read_take && low_addressed[counter] |=>
        capture_q[8*counter+:8] == frame_count_before[16*counter+8+:8])
    else $error("frame counter %0d kept %02h, the count was %04h", counter,
                $sampled(capture_q[8*counter+:8]), $sampled(frame_count_before[16*counter+:16]));

    `MT_ANTECEDENT(mt_cfg_regs_checker, high_byte_only_on_take, clk, !rst_n || !reset_seen,
                   !(read_take && low_addressed[counter]))
    high_byte_only_on_take :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(read_take && low_addressed[counter]) |=>
        capture_q[8*counter+:8] == capture_before[8*counter+:8]);
  end

endmodule

bind mt_cfg_regs mt_cfg_regs_checker u_mt_cfg_regs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .phase              (phase),
    .window_hold        (window_hold),
    .write_valid        (write_valid),
    .apply_valid        (apply_valid),
    .held_valid         (held_valid),
    .read_take          (read_take),
    .reg_addr           (reg_addr),
    .read_data          (read_data),
    .frame_count        (frame_count),
    .capture_q          (capture_q),
    .shadow_field_start (shadow_field_start),
    .shadow_field_enable(shadow_field_enable)
);
