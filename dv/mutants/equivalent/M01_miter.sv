`include "mt_defs.vh"

// Row M01 against the time base: the same inputs, every output equal after reset
module m01_miter (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_link_strobe,
    input logic [            `MT_FCMD_W-1:0] s_fast_cmd,
    input logic [                       3:0] cfg_tag_offset,
    input logic [          `MT_IN_LINKS-1:0] link_deliver,
    input logic [`MT_IN_LINKS*`MT_TAG_W-1:0] link_tag,
    input logic [          `MT_IN_LINKS-1:0] link_error,
    input logic                              commit_fire
);

  `define MT_TIME_BASE_COPY(name, module_name) \
      wire [         `MT_L:0] name``_tok_valid; \
      wire [         `MT_L:0] name``_tok_commit; \
      wire                    name``_tok_crossing_reset; \
      wire [  `MT_CNUM_W-1:0] name``_cnum_next; \
      wire                    name``_align_restart; \
      wire                    name``_pack_strobe_err; \
      wire                    name``_pack_link_err; \
      wire                    name``_pack_train; \
      wire [  `MT_CNUM_W-1:0] name``_crossing_number; \
      wire [             3:0] name``_phase; \
      wire                    name``_phase_locked; \
      wire [ `MT_ORBIT_W-1:0] name``_orbit_count; \
      wire [             3:0] name``_events; \
      wire                    name``_upset; \
      module_name name ( \
          .clk               (clk), \
          .rst_n             (rst_n), \
          .s_link_strobe     (s_link_strobe), \
          .s_fast_cmd        (s_fast_cmd), \
          .cfg_tag_offset    (cfg_tag_offset), \
          .link_deliver      (link_deliver), \
          .link_tag          (link_tag), \
          .link_error        (link_error), \
          .commit_fire       (commit_fire), \
          .tok_valid         (name``_tok_valid), \
          .tok_commit        (name``_tok_commit), \
          .tok_crossing_reset(name``_tok_crossing_reset), \
          .cnum_next         (name``_cnum_next), \
          .align_restart     (name``_align_restart), \
          .pack_strobe_err   (name``_pack_strobe_err), \
          .pack_link_err     (name``_pack_link_err), \
          .pack_train        (name``_pack_train), \
          .crossing_number   (name``_crossing_number), \
          .phase             (name``_phase), \
          .phase_locked      (name``_phase_locked), \
          .orbit_count       (name``_orbit_count), \
          .ev_strobe_err     (name``_events[0]), \
          .ev_fcmd_invalid   (name``_events[1]), \
          .ev_off_wrap       (name``_events[2]), \
          .ev_tag_mismatch   (name``_events[3]), \
          .upset             (name``_upset) \
      ); \
      wire [2*`MT_L+2*`MT_CNUM_W+`MT_ORBIT_W+16:0] name``_out = { \
        name``_tok_valid, name``_tok_commit, name``_tok_crossing_reset, name``_cnum_next, \
        name``_align_restart, name``_pack_strobe_err, name``_pack_link_err, name``_pack_train, \
        name``_crossing_number, name``_phase, name``_phase_locked, name``_orbit_count, \
        name``_events, name``_upset \
      };

  `MT_TIME_BASE_COPY(gold, mt_time_base)
  `MT_TIME_BASE_COPY(gate, mt_time_base_mutant)

  // Reset in the first cycle, then free inputs
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // Same state in both copies but for the seen-zero bit, which may differ only in
  // phase 0, where it is written before anything reads it
  `define SAME(path) (gold.path.copy_a_reg == gate.path.copy_a_reg && \
      gold.path.copy_b_reg == gate.path.copy_b_reg && gold.path.copy_c_reg == gate.path.copy_c_reg)
  localparam int SEEN_ZERO = 12;
  localparam int REST = SEEN_ZERO - 1;

  wire relock_rest_same = gold.u_relock.copy_a_reg[REST:0] == gate.u_relock.copy_a_reg[REST:0] &&
      gold.u_relock.copy_b_reg[REST:0] == gate.u_relock.copy_b_reg[REST:0] &&
      gold.u_relock.copy_c_reg[REST:0] == gate.u_relock.copy_c_reg[REST:0];
  wire seen_zero_same = gold.u_relock.copy_a_reg[SEEN_ZERO] == gate.u_relock.copy_a_reg[SEEN_ZERO] &&
      gold.u_relock.copy_b_reg[SEEN_ZERO] == gate.u_relock.copy_b_reg[SEEN_ZERO] &&
      gold.u_relock.copy_c_reg[SEEN_ZERO] == gate.u_relock.copy_c_reg[SEEN_ZERO];
  wire gold_seen_zero_voted = gold.u_relock.copy_a_reg[SEEN_ZERO] == gold.u_relock.copy_b_reg[SEEN_ZERO] &&
      gold.u_relock.copy_a_reg[SEEN_ZERO] == gold.u_relock.copy_c_reg[SEEN_ZERO];
  wire gate_seen_zero_voted = gate.u_relock.copy_a_reg[SEEN_ZERO] == gate.u_relock.copy_b_reg[SEEN_ZERO] &&
      gate.u_relock.copy_a_reg[SEEN_ZERO] == gate.u_relock.copy_c_reg[SEEN_ZERO];
  wire chain_same = `SAME(g_chain[0].u_chain) && `SAME(g_chain[1].u_chain) &&
      `SAME(g_chain[2].u_chain) && `SAME(g_chain[3].u_chain) && `SAME(g_chain[4].u_chain) &&
      `SAME(g_chain[5].u_chain);
  wire state_same = `SAME(u_phase) && `SAME(u_locked) && `SAME(u_slot_err) && `SAME(u_cnum_next) &&
      `SAME(u_wrap) && `SAME(u_first) && `SAME(u_orbit) && `SAME(u_valid) && `SAME(u_commit) &&
      `SAME(u_strobe_err) && `SAME(u_link_err) && `SAME(u_restart) && `SAME(u_train) && chain_same &&
      relock_rest_same;

  always @(*) begin
    if (!first) begin
      assert (gold_out == gate_out);
      assert (state_same);
      assert (seen_zero_same ||
              (gold_phase == 4'd0 && gold_seen_zero_voted && gate_seen_zero_voted));
    end
  end

endmodule
