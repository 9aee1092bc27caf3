// Invariants of the packer and framer
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_packer_checker #(
    parameter int MAX_LINKS     = 13,
    parameter int BUF_PAYLOAD_W = 407
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                   `MT_L:0] tok_valid,
    input logic                              pack_train,
    input logic [            `MT_MODE_W-1:0] cfg_mode,
    input logic [              `MT_LW_W-1:0] cfg_latent_width,
    input logic [            `MT_BC_N_W-1:0] cfg_bc_n,
    input logic [     `MT_RAW_PAYLOAD_W-1:0] payload_next,
    input logic                              frame_training,
    input logic [                       3:0] cfg_out_links,
    input logic [                       7:0] cfg_train_count,
    input logic [            `MT_LINK_W-1:0] cfg_idle_word,
    input logic [            `MT_LINK_W-1:0] cfg_train_word,
    input logic [`MT_FIELDS*`MT_START_W-1:0] cfg_field_start,
    input logic [            `MT_FIELDS-1:0] cfg_field_enable,
    input logic [  MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    input logic                              m_link_strobe,
    input logic [                       7:0] train_left,
    input logic                              threshold_reg,
    input logic [         BUF_PAYLOAD_W-1:0] buf_payload,
    input logic [         `MT_POINTER_W-1:0] buf_pointer,
    input logic                              buf_trunc,
    input logic                              buf_record,
    input logic                              buf_record_cut,
    input logic [           `MT_START_W-1:0] cfg_payload_cap,
    input logic [            `MT_MODE_W-1:0] mode_value,
    input logic [         `MT_POINTER_W-1:0] pointer_value,
    input logic [           `MT_FLAGS_W-1:0] flags,
    input logic [         BUF_PAYLOAD_W-1:0] payload_value,
    input logic [    `MT_FRAME_COUNTERS-1:0] frame_event,
    input logic [          `MT_REPORT_W-1:0] upset_report,
    input logic [          `MT_REPORT_W-1:0] report_acc_reg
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
  localparam int FRAME_W = MAX_LINKS * LINK_W;
  localparam int START_W = `MT_START_W;
  localparam int CRC_W = `MT_CRC_W;
  localparam int EVENT_DELAY = `MT_FRAME_EVENT_DELAY;
  // The self-check reads the output register in this cycle after the strobe
  localparam int CHECK_DELAY = EVENT_DELAY - 2;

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

  // Frame CRC
  //
  // The CRC is computed here bit by bit from its definition: CRC-16 with polynomial 0x1021 and
  // initial value 0xFFFF over frame bits 32 OUT_LINKS - 1 down to 0, the field's own bits taken
  // as 0, remainder bit j at frame bit start + j.
  function automatic logic [CRC_W-1:0] frame_crc(input logic [FRAME_W-1:0] data,
                                                 input int out_links, input int crc_start);
    logic [CRC_W-1:0] crc;
    logic             message_bit;
    logic             feedback;
    int               top;
    crc = `MT_CRC_INIT;
    top = LINK_W * (out_links < MAX_LINKS ? out_links : MAX_LINKS);
    for (int b = top - 1; b >= 0; b--) begin
      message_bit = (b >= crc_start && b < crc_start + CRC_W) ? 1'b0 : data[b];
      feedback = crc[CRC_W-1] ^ message_bit;
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc = crc ^ `MT_CRC_POLY;
    end
    return crc;
  endfunction

  function automatic bit train_below(input logic [FRAME_W-1:0] data, input logic [3:0] out_links,
                                     input logic [LINK_W-1:0] word);
    train_below = 1'b1;
    for (int link = 0; link < MAX_LINKS; link++) begin
      if (link < int'(out_links) && data[link*LINK_W+:LINK_W] != word) begin
        train_below = 1'b0;
      end
    end
  endfunction

  logic             crc_enable;
  int               crc_start;
  logic [CRC_W-1:0] crc_expected;
  logic [CRC_W-1:0] crc_carried;

  assign crc_enable = cfg_field_enable[`MT_FIELD_CRC];
  assign crc_start  = int'(cfg_field_start[`MT_FIELD_CRC*START_W+:START_W]);

  always_comb begin
    crc_expected = frame_crc(m_link_data, int'(cfg_out_links), crc_start);
    crc_carried  = '0;
    for (int j = 0; j < CRC_W; j++) begin
      if (crc_start + j < FRAME_W) crc_carried[j] = m_link_data[crc_start+j];
    end
  end

  // Training flag of the frame from position 59 until the next token reaches 58, which is after
  // its self-check
  logic frame_training_reg;

  always_ff @(posedge clk) begin
    if (tok_valid[PACK_POS]) begin
      frame_training_reg <= frame_training;
    end
  end

  // Every data frame with the field enabled carries the CRC of the rest of its enabled links
  property p_crc_field;
    @(posedge clk) disable iff (!rst_n || !reset_seen) m_link_strobe && !frame_training_reg &&
        crc_enable |-> crc_carried == crc_expected;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_crc_field, clk, !rst_n || !reset_seen,
                 m_link_strobe && !frame_training_reg && crc_enable)
  a_crc_field :
  assert property (p_crc_field)
  else
    $error(
        "CRC field %04h at bit %0d, CRC of the frame %04h", crc_carried, crc_start, crc_expected
    );

  // A training frame is TRAIN_WORD on every enabled link, with no CRC in it
  property p_training_words;
    @(posedge clk) disable iff (!rst_n || !reset_seen) m_link_strobe && frame_training_reg |->
        train_below(
        m_link_data, cfg_out_links, cfg_train_word
    );
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_training_words, clk, !rst_n || !reset_seen,
                 m_link_strobe && frame_training_reg)
  a_training_words :
  assert property (p_training_words)
  else $error("training frame not TRAIN_WORD on every link below OUT_LINKS %0d", cfg_out_links);

  // Upset report
  //
  // A data frame taken at position 60 in cycle C reports every region that pulsed on upset_report
  // in a cycle from the previous data frame's C (or from the first cycle after reset) to C - 1.
  // We number the cycles from the first one after reset, keep the cycle of each region's latest
  // pulse and compare it with the window's first cycle, so the expectation does not depend on how
  // the packer gathers the pulses.
  localparam int REPORT_W = `MT_REPORT_W;
  localparam int REPORT_FIELD = `MT_FIELD_REPORT;

  longint                cycle_count;
  longint                window_first;
  longint                last_pulse        [REPORT_W];
  logic   [REPORT_W-1:0] report_window;
  logic   [REPORT_W-1:0] report_expect_reg;
  logic                  report_enable;
  int                    report_start;
  logic   [REPORT_W-1:0] report_carried;
  logic   [REPORT_W-1:0] report_train_bits;
  logic                  data_take;

  assign data_take = tok_valid[BUF_POS] && !frame_training_reg;

  always_comb begin
    for (int region = 0; region < REPORT_W; region++) begin
      report_window[region] = last_pulse[region] >= window_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count  <= 0;
      window_first <= 0;
      for (int region = 0; region < REPORT_W; region++) last_pulse[region] <= -1;
    end else begin
      cycle_count <= cycle_count + 1;
      for (int region = 0; region < REPORT_W; region++) begin
        if (upset_report[region]) last_pulse[region] <= cycle_count;
      end
      if (data_take) begin
        window_first <= cycle_count;
        report_expect_reg <= report_window;
      end
    end
  end

  assign report_enable = cfg_field_enable[REPORT_FIELD];
  assign report_start  = int'(cfg_field_start[REPORT_FIELD*START_W+:START_W]);

  always_comb begin
    report_carried = '0;
    report_train_bits = '0;
    for (int j = 0; j < REPORT_W; j++) begin
      if (report_start + j < FRAME_W) begin
        report_carried[j] = m_link_data[report_start+j];
        report_train_bits[j] = cfg_train_word[(report_start+j)%LINK_W];
      end
    end
  end

  // Every data frame with the field enabled carries the regions of its window
  property p_report_field;
    @(posedge clk) disable iff (!rst_n || !reset_seen) m_link_strobe && !frame_training_reg &&
        report_enable |-> report_carried == report_expect_reg;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_report_field, clk, !rst_n || !reset_seen,
                 m_link_strobe && !frame_training_reg && report_enable)
  a_report_field :
  assert property (p_report_field)
  else
    $error(
        "report field %b at bit %0d, regions of the window %b",
        $sampled(
            report_carried
        ),
        report_start,
        report_expect_reg
    );

  // A training frame carries TRAIN_WORD where the report would be
  property p_report_training;
    @(posedge clk) disable iff (!rst_n || !reset_seen) m_link_strobe && frame_training_reg &&
        report_enable && report_start + REPORT_W <= LINK_W * int'(cfg_out_links) |->
        report_carried == report_train_bits;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_report_training, clk, !rst_n || !reset_seen,
                 m_link_strobe && frame_training_reg && report_enable)
  a_report_training :
  assert property (p_report_training)
  else $error("training frame with report bits %b at bit %0d", report_carried, report_start);

  // The accumulator starts empty after reset
  property p_report_reset;
    @(posedge clk) disable iff (!reset_seen) !rst_n |=> report_acc_reg == '0;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_report_reset, clk, !reset_seen, !rst_n)
  a_report_reset :
  assert property (p_report_reset)
  else $error("report accumulator %b after reset", report_acc_reg);

  // Frame events
  //
  // strobe_age_reg[k] is high k cycles after a strobe, and a reset clears it as it clears the
  // pulses. The flags are those of the frame as the packer computes them at 60, and the mismatch
  // is our own CRC of the output register in the cycle the self-check reads it.
  logic [  EVENT_DELAY:1] strobe_age_reg;
  logic [`MT_FLAGS_W-1:0] event_flags_reg;
  logic                   mismatch_reg;
  logic [`MT_FLAGS_W-1:0] flag_events;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_age_reg <= '0;
    end else begin
      strobe_age_reg <= {strobe_age_reg[EVENT_DELAY-1:1], m_link_strobe};
    end
  end

  always_ff @(posedge clk) begin
    if (tok_valid[BUF_POS]) begin
      event_flags_reg <= frame_training_reg ? '0 : flags;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_age_reg[CHECK_DELAY]) begin
      mismatch_reg <= !frame_training_reg && crc_enable && crc_carried != crc_expected;
    end
  end

  assign flag_events[`MT_FLAG_LINK] = frame_event[`MT_FRAME_CLEAR_LINK_ERR];
  assign flag_events[`MT_FLAG_ZERO_SUM] = frame_event[`MT_FRAME_CLEAR_ZERO_SUM];
  assign flag_events[`MT_FLAG_TRUNC] = frame_event[`MT_FRAME_CLEAR_TRUNC];
  assign flag_events[`MT_FLAG_STROBE] = frame_event[`MT_FRAME_CLEAR_STROBE_ERR];

  // No event outside cycle S + 4
  property p_event_cycle;
    @(posedge clk) disable iff (!rst_n || !reset_seen) frame_event != '0 |->
        strobe_age_reg[EVENT_DELAY];
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_event_cycle, clk, !rst_n || !reset_seen, frame_event != '0)
  a_event_cycle :
  assert property (p_event_cycle)
  else
    $error(
        "frame_event %b away from %0d cycles after a strobe", $sampled(frame_event), EVENT_DELAY
    );

  // The frame's flags, zero in a training frame, and the self-check's verdict
  property p_event_values;
    @(posedge clk) disable iff (!rst_n || !reset_seen) strobe_age_reg[EVENT_DELAY] |->
        flag_events == event_flags_reg &&
        frame_event[`MT_FRAME_CLEAR_CRC_MISMATCH] == mismatch_reg;
  endproperty
  `MT_ANTECEDENT(mt_packer_checker, a_event_values, clk, !rst_n || !reset_seen,
                 strobe_age_reg[EVENT_DELAY])
  a_event_values :
  assert property (p_event_values)
  else
    $error(
        "frame_event %b, expected flags %b and mismatch %b",
        $sampled(
            frame_event
        ),
        event_flags_reg,
        mismatch_reg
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
    .cfg_train_word  (cfg_train_word),
    .cfg_field_start (cfg_field_start),
    .cfg_field_enable(cfg_field_enable),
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
    .payload_value   (payload_value[BUF_PAYLOAD_W-1:0]),
    .frame_event     (frame_event),
    .upset_report    (upset_report),
    .report_acc_reg  (report_acc_reg)
);
