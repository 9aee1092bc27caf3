// Lock bound and steady pattern of one link, from the specification's lock rules
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_link_lock_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  capture_step,
    input logic                  decide_step,
    input logic                  strobe,
    input logic [`MT_LINK_W-1:0] link_data,
    input logic                  restart,
    input logic [ `MT_RUN_W-1:0] lock_n,
    input logic                  locked
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int WORD_W = `MT_LINK_W;
  localparam int OFFSETS = `MT_OFFSETS;
  localparam int TAG_W = `MT_TAG_W;
  localparam int TAG_LO = 28;
  localparam int MARKER_BIT = 31;
  localparam int RUN_MAX = 15;

  // Captured words and their valid bits
  logic [WORD_W-1:0] word_now;
  logic [WORD_W-1:0] word_before;
  logic [WORD_W-1:0] word_before2;
  logic [       2:0] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_now <= '0;
      word_before <= '0;
      word_before2 <= '0;
      valid <= '0;
    end else if (capture_step) begin
      word_now <= strobe ? link_data : '0;
      word_before <= word_now;
      word_before2 <= word_before;
      valid <= {valid[1:0], strobe};
    end
  end

  // Searching crossings in a row on which each offset qualified
  logic [2*WORD_W-1:0] pair_now;
  logic [2*WORD_W-1:0] pair_before;
  logic [OFFSETS-1:0] clean;
  logic [3:0] clean_run[OFFSETS];
  logic reached;
  logic decided;
  logic steady;

  assign pair_now = {word_before, word_now};
  assign pair_before = {word_before2, word_before};

  always_comb begin
    for (int offset = 0; offset < OFFSETS; offset++) begin
      logic [WORD_W-1:0] aligned_now;
      logic [WORD_W-1:0] aligned_before;
      logic [ TAG_W-1:0] tag_now;
      logic [ TAG_W-1:0] tag_before;
      aligned_now = pair_now[offset+:WORD_W];
      aligned_before = pair_before[offset+:WORD_W];
      tag_now = aligned_now[TAG_LO+:TAG_W];
      tag_before = aligned_before[TAG_LO+:TAG_W];
      clean[offset] = (offset == 0 ? valid[1:0] == 2'b11 : valid == 3'b111) &&
          aligned_now[MARKER_BIT] &&
          (tag_now == TAG_W'(tag_before + 1) || (tag_now == 3'd0 && tag_before == 3'd3));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided <= 1'b0;
      reached <= 1'b0;
      for (int offset = 0; offset < OFFSETS; offset++) clean_run[offset] <= '0;
    end else begin
      decided <= decide_step;
      if (decide_step) begin
        reached <= 1'b0;
        for (int offset = 0; offset < OFFSETS; offset++) begin
          logic [3:0] run;
          if ((locked && !restart) || !clean[offset]) begin
            run = '0;
          end else if (restart) begin
            run = 4'd1;
          end else begin
            run = clean_run[offset] == 4'(RUN_MAX) ? clean_run[offset] : clean_run[offset] + 1'b1;
          end
          clean_run[offset] <= run;
          if (run != '0 && run >= 4'(lock_n)) begin
            reached <= 1'b1;
          end
        end
      end
    end
  end

  // Every valid word in the window is the same one, which includes the first
  // crossings after reset and those next to a missing strobe
  assign steady = (!valid[0] || !valid[1] || word_now == word_before) &&
      (!valid[0] || !valid[2] || word_now == word_before2) &&
      (!valid[1] || !valid[2] || word_before == word_before2);

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_lock_within_bound, clk, !rst_n || !reset_seen,
                 decided && reached)
  a_lock_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) decided && reached |-> locked)
  else $error("an offset qualified on LOCK_N searching crossings but the link is not locked");

  `MT_ANTECEDENT(mt_formal_link_lock_checker, a_steady_never_locks, clk, !rst_n || !reset_seen,
                 decide_step && steady && (!locked || restart))
  a_steady_never_locks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decide_step && steady && (!locked || restart) |=> !locked)
  else $error("link locked on a steady pattern");

endmodule

bind mt_link_lock mt_formal_link_lock_checker u_mt_formal_link_lock_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .capture_step(capture_step),
    .decide_step (decide_step),
    .strobe      (strobe),
    .link_data   (link_data),
    .restart     (restart),
    .lock_n      (lock_n),
    .locked      (locked)
);
