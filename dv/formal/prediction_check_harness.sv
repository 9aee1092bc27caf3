// Prediction check of mt_pattern_gen: every capture that takes a word staged for a wrong number is
// flagged, and no capture whose words were staged on time in owning slots is
`include "mt_defs.vh"

module prediction_check_harness (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            token_start,
    input logic [   `MT_L:`MT_SLOT_CYCLES] tok_valid_late,
    input logic [          `MT_CNUM_W-1:0] cnum_next,
    input logic                            tok_crossing_reset,
    input logic                            s_link_strobe,
    input logic [        `MT_IN_LINKS-1:0] cfg_pattern_source,
    input logic [`MT_PATTERN_LENGTH_W-1:0] cfg_pattern_length,
    input logic [  `MT_PATTERN_SLIP_W-1:0] cfg_pattern_slip,
    input logic                            cfg_pattern_header,
    input logic [                     3:0] cfg_pattern_tag_offset,
    input logic                            pattern_copy,
    input logic [        `MT_IN_LINKS-1:0] pattern_restart,
    input logic                            pattern_win_read,
    input logic                            pattern_win_write,
    input logic [                     9:0] pattern_win_addr,
    input logic [                     7:0] pattern_win_wdata
);

  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINKS = `MT_IN_LINKS;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam logic [CNUM_W-1:0] CNUM_LAST = `MT_CROSSINGS - 1;
  localparam int POS_ENTRY = 2;

  function automatic logic [CNUM_W-1:0] next_number(input logic [CNUM_W-1:0] number);
    return number == CNUM_LAST ? '0 : number + 1'b1;
  endfunction

  // First cycle in reset, free rst_n after it
  logic started;

  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Token line
  //
  // Tokens start at least 13 cycles apart (interface specification, "Timing at the ports": one
  // strobe in every 13 cycles, a token at each phase 0), and the core reset clears the token line
  // ("Reset"). The counter since the last start gives positions 1 to 12 exactly. The unit reads no
  // position past 12, so the rest stay free. A token's crossing number is 0 to 3563 ("Crossing and
  // orbit counters").
  logic [    3:0] since_token;
  logic [`MT_L:0] tok_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_token <= 4'(SLOT);
    end else if (token_start) begin
      since_token <= 4'd1;
    end else if (since_token != 4'(SLOT)) begin
      since_token <= since_token + 1'b1;
    end
  end

  always @(*) begin
    if (since_token != 4'(SLOT)) begin
      assume (!token_start);
    end
    if (token_start) begin
      assume (cnum_next <= CNUM_LAST);
    end
  end

  always @(*) begin
    tok_valid = '0;
    tok_valid[0] = token_start;
    for (int position = 1; position < SLOT; position++) begin
      tok_valid[position] = since_token == 4'(position);
    end
    tok_valid[`MT_L:SLOT] = tok_valid_late;
  end

  logic [                 7:0] pattern_win_rdata;
  logic                        gen_error_event;
  logic                        pattern_upset;
  logic [LINKS*`MT_LINK_W-1:0] gen_word;
  logic [           LINKS-1:0] gen_fail_high;
  logic [           LINKS-1:0] gen_fail_low;
  logic [           LINKS-1:0] gen_parity_fail;
  logic [           LINKS-1:0] gen_predict_fail;
  logic [           LINKS-1:0] pattern_restart_link;

  mt_pattern_gen u_gen (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tok_valid             (tok_valid),
      .cnum_next             (cnum_next),
      .tok_crossing_reset    (tok_crossing_reset),
      .s_link_strobe         (s_link_strobe),
      .cfg_pattern_source    (cfg_pattern_source),
      .cfg_pattern_length    (cfg_pattern_length),
      .cfg_pattern_slip      (cfg_pattern_slip),
      .cfg_pattern_header    (cfg_pattern_header),
      .cfg_pattern_tag_offset(cfg_pattern_tag_offset),
      .pattern_copy          (pattern_copy),
      .pattern_restart       (pattern_restart),
      .pattern_win_read      (pattern_win_read),
      .pattern_win_write     (pattern_win_write),
      .pattern_win_addr      (pattern_win_addr),
      .pattern_win_wdata     (pattern_win_wdata),
      .pattern_win_rdata     (pattern_win_rdata),
      .gen_error_event       (gen_error_event),
      .pattern_upset         (pattern_upset),
      .gen_word              (gen_word),
      .gen_fail_high         (gen_fail_high),
      .gen_fail_low          (gen_fail_low),
      .gen_parity_fail       (gen_parity_fail),
      .gen_predict_fail      (gen_predict_fail),
      .pattern_restart_link  (pattern_restart_link)
  );

  // Crossing number of the token in flight
  logic [CNUM_W-1:0] token_number;
  logic [CNUM_W-1:0] capture_number;

  assign token_number = tok_crossing_reset ? '0 : cnum_next;

  always @(posedge clk) begin
    if (token_start) begin
      capture_number <= token_number;
    end
  end

  // The last two slots: the number each staged its entry for and whether it owned the memory.
  // A slot stages at its entry position, the first after the copy of the pattern group in
  // position 1, and nothing is staged from reset until then.
  logic [CNUM_W-1:0] newer_for;
  logic              newer_owned;
  logic              newer_known;
  logic [CNUM_W-1:0] older_for;
  logic              older_owned;
  logic              older_known;

  always @(posedge clk) begin
    if (!rst_n) begin
      newer_known <= 1'b0;
      older_known <= 1'b0;
    end else if (tok_valid[POS_ENTRY]) begin
      newer_known <= 1'b1;
      older_known <= newer_known;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[POS_ENTRY]) begin
      newer_for   <= next_number(next_number(capture_number));
      newer_owned <= |cfg_pattern_source;
      older_for   <= newer_for;
      older_owned <= newer_owned;
    end
  end

  // At the capture of crossing n the word takes W(n) from the slot two tokens back, and W(n + 1)
  // from the last slot when the slip is not 0
  logic wrong_high;
  logic wrong_low;
  logic slipped;

  assign wrong_high = !older_known || !older_owned || older_for != token_number;
  assign wrong_low = !newer_known || !newer_owned || newer_for != next_number(token_number);
  assign slipped = cfg_pattern_slip != '0;

  always @(*) begin
    if (started && token_start) begin
      assert (gen_predict_fail == {LINKS{wrong_high || (slipped && wrong_low)}});
      if (wrong_high) begin
        assert (gen_fail_high == '1);
      end
      if (slipped && wrong_low) begin
        assert (gen_fail_low == '1);
      end
      if (!slipped) begin
        assert (gen_fail_low == '0);
      end
      assert ((gen_fail_high | gen_fail_low) == (gen_parity_fail | gen_predict_fail));
    end
  end

  // Helper invariants for the induction, proved with the rest. Between the capture and the entry
  // position entry A already holds what B holds, and after it A is the older slot's.
  logic just_captured;

  assign just_captured = since_token == 4'd1 || since_token == 4'(POS_ENTRY);

  always @(*) begin
    if (started) begin
      assert (since_token != '0 && since_token <= 4'(SLOT));
      assert (!pattern_upset);
      if (since_token != 4'(SLOT)) begin
        assert (capture_number <= CNUM_LAST);
        assert (u_gen.number_reg == capture_number);
      end
      if (since_token >= 4'(POS_ENTRY) && since_token != 4'(SLOT)) begin
        assert (u_gen.target_reg == next_number(next_number(capture_number)));
        assert (u_gen.target_pred_reg == next_number(capture_number));
      end
      assert (u_gen.valid_b == (newer_known && newer_owned));
      if (newer_known) begin
        assert (newer_for <= CNUM_LAST);
        assert (u_gen.for_b == newer_for);
        assert (next_number(u_gen.pred_b) == newer_for);
        assert (u_gen.pred_b <= CNUM_LAST);
      end
      if (just_captured) begin
        assert (u_gen.valid_a == u_gen.valid_b);
        assert (u_gen.for_a == u_gen.for_b);
      end else begin
        assert (u_gen.valid_a == (older_known && older_owned));
        if (older_known) begin
          assert (older_for <= CNUM_LAST);
          assert (u_gen.for_a == older_for);
        end
      end
    end
  end

endmodule
