`include "mt_defs.vh"

// Word alignment of the twelve input links. Each link is searched, locked and
// cut into its four charge codes on its own, from token positions 0 to 3, and
// the codes, delivery and error flags and tags hold from position 4 for one
// slot. Each link captures either its deserializer word or the pattern
// generator's word.
module mt_link_aligner (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [`MT_IN_LINKS*`MT_LINK_W-1:0] s_link_data,
    input  wire                               s_link_strobe,
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 0 to 3 are used here
    input  wire [                    `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                               align_restart,
    input  wire [           `MT_IN_LINKS-1:0] cfg_pattern_source,
    input  wire [     `MT_PATTERN_SLIP_W-1:0] cfg_pattern_slip,
    input  wire [`MT_IN_LINKS*`MT_LINK_W-1:0] gen_word,
    input  wire [           `MT_IN_LINKS-1:0] gen_fail_high,
    input  wire [           `MT_IN_LINKS-1:0] gen_fail_low,
    input  wire [           `MT_IN_LINKS-1:0] gen_parity_fail,
    input  wire [           `MT_IN_LINKS-1:0] gen_predict_fail,
    input  wire [           `MT_IN_LINKS-1:0] pattern_restart_link,
    input  wire [           `MT_IN_LINKS-1:0] cfg_link_enable,
    input  wire [              `MT_RUN_W-1:0] cfg_lock_n,
    input  wire [             `MT_LOSS_W-1:0] cfg_loss_n,
    output wire [   `MT_CELLS*`MT_CODE_W-1:0] cell_code,
    output wire [           `MT_IN_LINKS-1:0] link_deliver,
    output wire [           `MT_IN_LINKS-1:0] link_error,
    output wire [ `MT_IN_LINKS*`MT_TAG_W-1:0] link_tag,
    output wire [           `MT_IN_LINKS-1:0] link_locked,
    output wire [`MT_IN_LINKS*`MT_LINK_W-1:0] captured_word,
    output wire                               captured_valid,
    output wire [           `MT_IN_LINKS-1:0] captured_parity_fail,
    output wire [           `MT_IN_LINKS-1:0] captured_predict_fail,
    output wire                               upset
);

  localparam LINKS = `MT_IN_LINKS;
  localparam WORD_W = `MT_LINK_W;
  localparam TAG_W = `MT_TAG_W;
  localparam CELLS_W = `MT_CELLS_PER_LINK * `MT_CODE_W;

  wire [LINKS-1:0] link_upset;
  /* verilator lint_off UNUSEDSIGNAL */  // the links' copies are equal
  wire [LINKS-1:0] link_captured_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      mt_link_lock u_lock (
          .clk                  (clk),
          .rst_n                (rst_n),
          .capture_step         (tok_valid[`MT_TP_CAPTURE]),
          .qualify_step         (tok_valid[`MT_TP_ALIGN]),
          .decide_step          (tok_valid[`MT_TP_ALIGN_CFG]),
          .select_step          (tok_valid[`MT_TP_CELLS-1]),
          .strobe               (s_link_strobe),
          .link_data            (s_link_data[link*WORD_W+:WORD_W]),
          .gen_select           (cfg_pattern_source[link]),
          .gen_word             (gen_word[link*WORD_W+:WORD_W]),
          .gen_fail_high        (gen_fail_high[link]),
          .gen_fail_low         (gen_fail_low[link]),
          .gen_parity_fail      (gen_parity_fail[link]),
          .gen_predict_fail     (gen_predict_fail[link]),
          .slip                 (cfg_pattern_slip),
          .restart              (align_restart | pattern_restart_link[link]),
          .restart_stream       (pattern_restart_link[link]),
          .enable               (cfg_link_enable[link]),
          .lock_n               (cfg_lock_n),
          .loss_n               (cfg_loss_n),
          .cells                (cell_code[link*CELLS_W+:CELLS_W]),
          .deliver              (link_deliver[link]),
          .error                (link_error[link]),
          .tag                  (link_tag[link*TAG_W+:TAG_W]),
          .locked               (link_locked[link]),
          .captured_word        (captured_word[link*WORD_W+:WORD_W]),
          .captured_valid_now   (link_captured_valid[link]),
          .captured_parity_fail (captured_parity_fail[link]),
          .captured_predict_fail(captured_predict_fail[link]),
          .upset                (link_upset[link])
      );
    end
  endgenerate

  // Every link keeps the same valid bits, so link 0's stand for all
  assign captured_valid = link_captured_valid[0];
  assign upset = |link_upset;

endmodule
