// Invariants of the packer and framer
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_packer_checker #(
    parameter int MAX_LINKS     = 13,
    parameter int BUF_PAYLOAD_W = 407
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                 `MT_L:0] tok_valid,
    input logic                            pack_train,
    input logic [          `MT_MODE_W-1:0] cfg_mode,
    input logic [            `MT_LW_W-1:0] cfg_latent_width,
    input logic [          `MT_BC_N_W-1:0] cfg_bc_n,
    input logic [   `MT_RAW_PAYLOAD_W-1:0] payload_next,
    input logic                            frame_training,
    input logic [                     3:0] cfg_out_links,
    input logic [                     7:0] cfg_train_count,
    input logic [          `MT_LINK_W-1:0] cfg_idle_word,
    input logic [MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    input logic                            m_link_strobe,
    input logic [                     7:0] train_left,
    input logic                            threshold_reg,
    input logic [       BUF_PAYLOAD_W-1:0] buf_payload,
    input logic [       `MT_POINTER_W-1:0] buf_pointer,
    input logic                            buf_trunc,
    input logic                            buf_record,
    input logic                            buf_record_cut,
    input logic [         `MT_START_W-1:0] cfg_payload_cap,
    input logic [          `MT_MODE_W-1:0] mode_value,
    input logic [       `MT_POINTER_W-1:0] pointer_value,
    input logic [         `MT_FLAGS_W-1:0] flags,
    input logic [       BUF_PAYLOAD_W-1:0] payload_value
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINK_W = `MT_LINK_W;
  localparam int PACK_POS = `MT_TP_PACK;
  localparam int PAYLOAD_W = `MT_RAW_PAYLOAD_W;
  localparam int BUF_POS = `MT_TP_PAYLOAD;

  // Count of the run in progress, taken when the run starts
  logic [7:0] run_count_reg;
  logic       framed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_count_reg <= '0;
    end else if (tok_valid[PACK_POS] && pack_train) begin
      run_count_reg <= cfg_train_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_reg <= 1'b0;
    end else if (m_link_strobe) begin
      framed_reg <= 1'b1;
    end
  end

  function automatic bit idle_above(input logic [MAX_LINKS*LINK_W-1:0] data,
                                    input logic [3:0] out_links, input logic [LINK_W-1:0] idle);
    idle_above = 1'b1;
    for (int link = 0; link < MAX_LINKS; link++) begin
      if (link >= int'(out_links) && data[link*LINK_W+:LINK_W] != idle) begin
        idle_above = 1'b0;
      end
    end
  endfunction

  // Payload width W of the mode, 0 for a mode without a payload of its own here
  function automatic int payload_width(input logic [`MT_MODE_W-1:0] mode,
                                       input logic [`MT_LW_W-1:0] latent_width,
                                       input logic [`MT_BC_N_W-1:0] bc_n);
    case (mode)
      `MT_MODE_ENCODER, `MT_MODE_ENCODER_B, `MT_MODE_AUTO, `MT_MODE_AUTO_B:
      return `MT_LATENTS * int'(latent_width);
      `MT_MODE_BEST_CHOICE: return `MT_BC_PAIR_W * int'(bc_n);
      `MT_MODE_STC: return `MT_STC_PAYLOAD_W;
      `MT_MODE_REPEATER: return `MT_RAW_PAYLOAD_W;
      default: return 0;
    endcase
  endfunction

  function automatic bit zero_above(input logic [PAYLOAD_W-1:0] payload, input int width);
    for (int b = width; b < PAYLOAD_W; b++) begin
      if (payload[b] !== 1'b0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Tokens one slot apart at the output position
  property p_token_spacing;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[L] |-> !(|tok_valid[L-1:L-SLOT+1]);
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_token_spacing, clk, !rst_n || !reset_seen, tok_valid[L])
  a_token_spacing :
  assert property (p_token_spacing)
  else $error("two tokens closer than a slot in the packer positions");

  // Strobe exactly at position 64
  property p_strobe_position;
    @(posedge clk) disable iff (!rst_n || !reset_seen) m_link_strobe == tok_valid[L];
  endproperty
  a_strobe_position :
  assert property (p_strobe_position)
  else $error("m_link_strobe %0b with token at 64 %0b", m_link_strobe, tok_valid[L]);

  // Frame changes only with the strobe
  property p_data_hold;
    @(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) && $changed(
        m_link_data
    ) |-> m_link_strobe;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_data_hold, clk, !rst_n || !reset_seen, $past(rst_n)
                 && $changed(m_link_data))
  a_data_hold :
  assert property (p_data_hold)
  else $error("m_link_data changed without m_link_strobe");

  // Zero before the first frame
  property p_zero_before_frame;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !framed_reg && !m_link_strobe |-> m_link_data == '0;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_zero_before_frame, clk, !rst_n || !reset_seen,
                 !framed_reg && !m_link_strobe)
  a_zero_before_frame :
  assert property (p_zero_before_frame)
  else $error("m_link_data not zero before the first frame after reset");

  // Links from OUT_LINKS up carry the idle word
  property p_idle_links;
    @(posedge clk) disable iff (!rst_n || !reset_seen) m_link_strobe |-> idle_above(
        m_link_data, cfg_out_links, cfg_idle_word
    );
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_idle_links, clk, !rst_n || !reset_seen, m_link_strobe)
  a_idle_links :
  assert property (p_idle_links)
  else $error("a link from OUT_LINKS %0d up does not carry the idle word", cfg_out_links);

  // Training counter loads only at position 58
  property p_train_load;
    @(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) && $changed(
        train_left
    ) |-> $past(
        tok_valid[PACK_POS]
    );
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_train_load, clk, !rst_n || !reset_seen, $past(rst_n)
                 && $changed(train_left))
  a_train_load :
  assert property (p_train_load)
  else $error("training counter changed away from position 58");

  // The run never owes more frames than TRAIN_COUNT of the crossing that started it, so it is
  // below cfg_train_count whenever no commit has changed that since.
  property p_train_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) train_left != '0 |-> train_left < run_count_reg;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_train_bound, clk, !rst_n || !reset_seen, train_left != '0)
  a_train_bound :
  assert property (p_train_bound)
  else $error("training counter %0d not below the run's count %0d", train_left, run_count_reg);

  // The payload is zero above the mode's width
  property p_payload_width;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[PACK_POS] |-> zero_above(
        payload_next, payload_width(cfg_mode, cfg_latent_width, cfg_bc_n)
    );
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_payload_width, clk, !rst_n || !reset_seen,
                 tok_valid[PACK_POS])
  a_payload_width :
  assert property (p_payload_width)
  else $error("payload of mode %0d not zero above its width", cfg_mode);

  // Training flag with the token at 58 when a reset with a count arrives or a run owes frames
  property p_training_flag;
    @(posedge clk) disable iff (!rst_n || !reset_seen) frame_training == (tok_valid[PACK_POS] && (pack_train ?
        cfg_train_count != 0 : train_left != 0));
  endproperty
  a_training_flag :
  assert property (p_training_flag)
  else $error("frame_training %0b does not follow the training run", frame_training);

  // The buffer's bits stay inside the payload field in threshold-sum frames and in the record
  // frames of the automatic modes, and its pointer inside the bits taken in threshold-sum frames
  logic auto_mode;
  logic record_frame;

  assign auto_mode = cfg_mode == `MT_MODE_AUTO || cfg_mode == `MT_MODE_AUTO_B;
  assign record_frame = auto_mode && buf_record;

  property p_buffer_inside_field;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[BUF_POS] && (threshold_reg ||
        record_frame) |-> (buf_payload >> cfg_payload_cap) == '0 && (!threshold_reg ||
        buf_pointer == `MT_POINTER_NONE || buf_pointer < cfg_payload_cap);
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_buffer_inside_field, clk, !rst_n || !reset_seen,
                 tok_valid[BUF_POS] && (threshold_reg || record_frame))
  a_buffer_inside_field :
  assert property (p_buffer_inside_field)
  else $error("buffer payload or pointer 0x%0h beyond P %0d", buf_pointer, cfg_payload_cap);

  // A record frame carries the buffer's record, mode field 6 and record pointer 0
  property p_record_frame_fields;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[BUF_POS] && record_frame |->
        mode_value == `MT_FRAME_MODE_RECORD && pointer_value == '0 && payload_value == buf_payload;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_record_frame_fields, clk, !rst_n || !reset_seen,
                 tok_valid[BUF_POS] && record_frame)
  a_record_frame_fields :
  assert property (p_record_frame_fields)
  else
    $error(
        "record frame with mode field %0d, pointer 0x%0h or a payload not the buffer's",
        mode_value,
        pointer_value
    );

  // A latents frame of mode 6 names topology A (0) and of mode 7 topology B (5), pointer 0x1FF
  property p_latents_frame_fields;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[BUF_POS] && auto_mode &&
        !buf_record |-> pointer_value == `MT_POINTER_NONE && mode_value == (cfg_mode ==
        `MT_MODE_AUTO ? `MT_MODE_ENCODER : `MT_MODE_ENCODER_B);
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_latents_frame_fields, clk, !rst_n || !reset_seen,
                 tok_valid[BUF_POS] && auto_mode && !buf_record)
  a_latents_frame_fields :
  assert property (p_latents_frame_fields)
  else
    $error(
        "latents frame of mode %0d with mode field %0d or pointer 0x%0h",
        cfg_mode,
        mode_value,
        pointer_value
    );

  // Modes 0 to 5 carry MODE itself
  property p_mode_field_is_mode;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[BUF_POS] && !auto_mode |->
        mode_value == cfg_mode;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_mode_field_is_mode, clk, !rst_n || !reset_seen,
                 tok_valid[BUF_POS] && !auto_mode)
  a_mode_field_is_mode :
  assert property (p_mode_field_is_mode)
  else $error("mode field %0d in mode %0d", mode_value, cfg_mode);

  // The truncation flag: the buffer's, or a cut record in a record frame
  property p_truncation_flag;
    @(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[BUF_POS] |->
        flags[`MT_FLAG_TRUNC] == (buf_trunc || record_frame && buf_record_cut);
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_truncation_flag, clk, !rst_n || !reset_seen,
                 tok_valid[BUF_POS])
  a_truncation_flag :
  assert property (p_truncation_flag)
  else
    $error(
        "truncation flag %0b with the buffer's %0b, record %0b and cut %0b",
        flags[`MT_FLAG_TRUNC],
        buf_trunc,
        buf_record,
        buf_record_cut
    );

endmodule

bind mt_packer mt_packer_checker #(
    .MAX_LINKS    (MAX_LINKS),
    .BUF_PAYLOAD_W(BUF_PAYLOAD_W)
) u_packer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tok_valid       (tok_valid),
    .pack_train      (pack_train),
    .cfg_mode        (cfg_mode),
    .cfg_latent_width(cfg_latent_width),
    .cfg_bc_n        (cfg_bc_n),
    .payload_next    (payload_next),
    .frame_training  (frame_training),
    .cfg_out_links   (cfg_out_links),
    .cfg_train_count (cfg_train_count),
    .cfg_idle_word   (cfg_idle_word),
    .m_link_data     (m_link_data),
    .m_link_strobe   (m_link_strobe),
    .train_left      (train_left),
    .threshold_reg   (threshold_reg),
    .buf_payload     (buf_payload),
    .buf_pointer     (buf_pointer),
    .buf_trunc       (buf_trunc),
    .buf_record      (buf_record),
    .buf_record_cut  (buf_record_cut),
    .cfg_payload_cap (cfg_payload_cap),
    .mode_value      (mode_value),
    .pointer_value   (pointer_value),
    .flags           (flags),
    .payload_value   (payload_value[BUF_PAYLOAD_W-1:0])
);
