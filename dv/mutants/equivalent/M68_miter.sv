`include "mt_defs.vh"

// Row M68 against the lock unit of one link: the same inputs, every output and
// every register equal after reset
module m68_miter (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          capture_step,
    input logic                          qualify_step,
    input logic                          decide_step,
    input logic                          select_step,
    input logic                          strobe,
    input logic [        `MT_LINK_W-1:0] link_data,
    input logic                          gen_select,
    input logic [        `MT_LINK_W-1:0] gen_word,
    input logic                          gen_fail_high,
    input logic                          gen_fail_low,
    input logic                          gen_parity_fail,
    input logic                          gen_predict_fail,
    input logic [`MT_PATTERN_SLIP_W-1:0] slip,
    input logic                          restart,
    input logic                          restart_stream,
    input logic                          enable,
    input logic [         `MT_RUN_W-1:0] lock_n,
    input logic [        `MT_LOSS_W-1:0] loss_n
);

  localparam int OUT_W = `MT_CELLS_PER_LINK * `MT_CODE_W + `MT_TAG_W + `MT_LINK_W + 7;

  `define MT_LINK_LOCK_COPY(name, module_name) \
      wire [`MT_CELLS_PER_LINK*`MT_CODE_W-1:0] name``_cells; \
      wire                                     name``_deliver; \
      wire                                     name``_error; \
      wire [                    `MT_TAG_W-1:0] name``_tag; \
      wire                                     name``_locked; \
      wire [                   `MT_LINK_W-1:0] name``_captured_word; \
      wire                                     name``_captured_valid_now; \
      wire                                     name``_captured_parity_fail; \
      wire                                     name``_captured_predict_fail; \
      wire                                     name``_upset; \
      module_name name ( \
          .clk                  (clk), \
          .rst_n                (rst_n), \
          .capture_step         (capture_step), \
          .qualify_step         (qualify_step), \
          .decide_step          (decide_step), \
          .select_step          (select_step), \
          .strobe               (strobe), \
          .link_data            (link_data), \
          .gen_select           (gen_select), \
          .gen_word             (gen_word), \
          .gen_fail_high        (gen_fail_high), \
          .gen_fail_low         (gen_fail_low), \
          .gen_parity_fail      (gen_parity_fail), \
          .gen_predict_fail     (gen_predict_fail), \
          .slip                 (slip), \
          .restart              (restart), \
          .restart_stream       (restart_stream), \
          .enable               (enable), \
          .lock_n               (lock_n), \
          .loss_n               (loss_n), \
          .cells                (name``_cells), \
          .deliver              (name``_deliver), \
          .error                (name``_error), \
          .tag                  (name``_tag), \
          .locked               (name``_locked), \
          .captured_word        (name``_captured_word), \
          .captured_valid_now   (name``_captured_valid_now), \
          .captured_parity_fail (name``_captured_parity_fail), \
          .captured_predict_fail(name``_captured_predict_fail), \
          .upset                (name``_upset) \
      ); \
      wire [OUT_W-1:0] name``_out = { \
        name``_cells, name``_deliver, name``_error, name``_tag, name``_locked, name``_captured_word, \
        name``_captured_valid_now, name``_captured_parity_fail, name``_captured_predict_fail, \
        name``_upset \
      };

  `MT_LINK_LOCK_COPY(gold, mt_link_lock)
  `MT_LINK_LOCK_COPY(gate, mt_link_lock_mutant)

  // Reset in the first cycle, then free inputs
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // Same state in both copies
  `define SAME_TMR(path) (gold.path.copy_a_reg == gate.path.copy_a_reg && \
      gold.path.copy_b_reg == gate.path.copy_b_reg && gold.path.copy_c_reg == gate.path.copy_c_reg)
  `define SAME(path) (gold.path == gate.path)

  wire words_same = `SAME(cur_reg) && `SAME(prev_reg) && `SAME(prev2_reg) && `SAME(qualify_reg);
  wire fails_same = `SAME(fail_high_reg) && `SAME(fail_low_reg) && `SAME(fail_high_prev_reg) &&
      `SAME(fail_low_prev_reg) && `SAME(parity_fail_reg) && `SAME(predict_fail_reg);
  wire lock_same = `SAME_TMR(u_captured_valid) && `SAME_TMR(u_lock_flag) && `SAME_TMR(u_lock_offset) &&
      `SAME_TMR(u_loss_count) && `SAME_TMR(u_run_counts) && `SAME_TMR(u_quiet_count) &&
      `SAME_TMR(u_quiet_first);
  wire outputs_same = `SAME(cells_reg) && `SAME(deliver_reg) && `SAME(error_reg) && `SAME(tag_reg);

  always @(*) begin
    if (!first) begin
      assert (gold_out == gate_out);
      assert (words_same && fails_same && lock_same && outputs_same);
    end
  end

endmodule
