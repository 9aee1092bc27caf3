// Containment of one upset report pulse: two packers see the same inputs but for one region bit
// of upset_report in one cycle. Outside the frame CRC field their frames may differ only in that
// region's report bit, in one data frame at most, and nowhere with the report field disabled.
`include "mt_defs.vh"

module report_contain_harness #(
    parameter int MAX_LINKS = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    token_start,
    input logic                                    pulse,
    input logic [                             1:0] region,
    input logic [                `MT_REPORT_W-1:0] upset_report,
    input logic                                    pack_strobe_err,
    input logic                                    pack_link_err,
    input logic                                    pack_train,
    input logic [                  `MT_CNUM_W-1:0] crossing_number,
    input logic [                   `MT_SUM_W-1:0] module_sum,
    input logic                                    zero_sum,
    input logic [`MT_LATENTS*`MT_LATENT_MAX_W-1:0] latent,
    input logic [            `MT_BC_PAYLOAD_W-1:0] bc_payload,
    input logic [           `MT_STC_PAYLOAD_W-1:0] stc_payload,
    input logic [           `MT_RAW_PAYLOAD_W-1:0] raw_payload,
    input logic [`MT_BUF_PAYLOAD_W(MAX_LINKS)-1:0] buf_payload,
    input logic [               `MT_POINTER_W-1:0] buf_pointer,
    input logic                                    buf_trunc,
    input logic                                    buf_record,
    input logic                                    buf_record_cut,
    input logic [                  `MT_MODE_W-1:0] cfg_mode,
    input logic [                    `MT_LW_W-1:0] cfg_latent_width,
    input logic [                  `MT_BC_N_W-1:0] cfg_bc_n,
    input logic [             `MT_OUT_LINKS_W-1:0] cfg_out_links,
    input logic [           `MT_TRAIN_COUNT_W-1:0] cfg_train_count,
    input logic [                `MT_HEADER_W-1:0] cfg_header,
    input logic [                  `MT_LINK_W-1:0] cfg_idle_word,
    input logic [                  `MT_LINK_W-1:0] cfg_train_word,
    input logic [      `MT_FIELDS*`MT_START_W-1:0] cfg_field_start,
    input logic [                  `MT_FIELDS-1:0] cfg_field_enable,
    input logic [                 `MT_START_W-1:0] cfg_payload_cap
);

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int FIELDS = `MT_FIELDS;
  localparam int START_W = `MT_START_W;
  localparam int REPORT_W = `MT_REPORT_W;
  localparam int FRAME_W = MAX_LINKS * `MT_LINK_W;
  localparam int LATENTS = `MT_LATENTS;
  localparam int PAIR_W = `MT_BC_PAIR_W;
  localparam int VALUE_POS = `MT_TP_PACK;
  localparam int TAKE_POS = `MT_TP_PAYLOAD;
  localparam int SETTINGS_W = 2 + `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W +
      `MT_TRAIN_COUNT_W + `MT_HEADER_W + 2 * `MT_LINK_W + FIELDS * (START_W + 1) + START_W;

  // Token line as the time base drives it, one start per slot at most. The packer reads no
  // position below VALUE_POS, so tokens enter there.
  logic [          L:0] tok_valid;
  logic [L:VALUE_POS+1] line;
  logic [          4:0] since_start;

  assign tok_valid = {line, token_start, {VALUE_POS{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      line <= '0;
      since_start <= 5'(SLOT);
    end else begin
      line <= tok_valid[L-1:VALUE_POS];
      if (token_start) begin
        since_start <= 5'd1;
      end else if (since_start != 5'(SLOT)) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  logic [           FRAME_W-1:0] m_link_data_a;
  logic [           FRAME_W-1:0] m_link_data_b;
  logic                          m_link_strobe_a;
  logic                          m_link_strobe_b;
  logic                          frame_training_a;
  logic                          frame_training_b;
  logic [`MT_FRAME_COUNTERS-1:0] frame_event_a;
  logic [`MT_FRAME_COUNTERS-1:0] frame_event_b;
  logic                          upset_a;
  logic                          upset_b;
  logic [          REPORT_W-1:0] flip;
  logic [          REPORT_W-1:0] upset_report_b;

  assign flip = pulse ? REPORT_W'(1) << region : '0;
  assign upset_report_b = upset_report ^ flip;

  mt_packer #(
      .MAX_LINKS(MAX_LINKS)
  ) u_packer_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .tok_valid       (tok_valid),
      .pack_strobe_err (pack_strobe_err),
      .pack_link_err   (pack_link_err),
      .pack_train      (pack_train),
      .crossing_number (crossing_number),
      .module_sum      (module_sum),
      .zero_sum        (zero_sum),
      .latent          (latent),
      .bc_payload      (bc_payload),
      .stc_payload     (stc_payload),
      .raw_payload     (raw_payload),
      .buf_payload     (buf_payload),
      .buf_pointer     (buf_pointer),
      .buf_trunc       (buf_trunc),
      .buf_record      (buf_record),
      .buf_record_cut  (buf_record_cut),
      .upset_report    (upset_report),
      .cfg_mode        (cfg_mode),
      .cfg_latent_width(cfg_latent_width),
      .cfg_bc_n        (cfg_bc_n),
      .cfg_out_links   (cfg_out_links),
      .cfg_train_count (cfg_train_count),
      .cfg_header      (cfg_header),
      .cfg_idle_word   (cfg_idle_word),
      .cfg_train_word  (cfg_train_word),
      .cfg_field_start (cfg_field_start),
      .cfg_field_enable(cfg_field_enable),
      .cfg_payload_cap (cfg_payload_cap),
      .m_link_data     (m_link_data_a),
      .m_link_strobe   (m_link_strobe_a),
      .frame_training  (frame_training_a),
      .frame_event     (frame_event_a),
      .upset           (upset_a)
  );

  mt_packer #(
      .MAX_LINKS(MAX_LINKS)
  ) u_packer_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .tok_valid       (tok_valid),
      .pack_strobe_err (pack_strobe_err),
      .pack_link_err   (pack_link_err),
      .pack_train      (pack_train),
      .crossing_number (crossing_number),
      .module_sum      (module_sum),
      .zero_sum        (zero_sum),
      .latent          (latent),
      .bc_payload      (bc_payload),
      .stc_payload     (stc_payload),
      .raw_payload     (raw_payload),
      .buf_payload     (buf_payload),
      .buf_pointer     (buf_pointer),
      .buf_trunc       (buf_trunc),
      .buf_record      (buf_record),
      .buf_record_cut  (buf_record_cut),
      .upset_report    (upset_report_b),
      .cfg_mode        (cfg_mode),
      .cfg_latent_width(cfg_latent_width),
      .cfg_bc_n        (cfg_bc_n),
      .cfg_out_links   (cfg_out_links),
      .cfg_train_count (cfg_train_count),
      .cfg_header      (cfg_header),
      .cfg_idle_word   (cfg_idle_word),
      .cfg_train_word  (cfg_train_word),
      .cfg_field_start (cfg_field_start),
      .cfg_field_enable(cfg_field_enable),
      .cfg_payload_cap (cfg_payload_cap),
      .m_link_data     (m_link_data_b),
      .m_link_strobe   (m_link_strobe_b),
      .frame_training  (frame_training_b),
      .frame_event     (frame_event_b),
      .upset           (upset_b)
  );

  // Field widths of the frame format
  logic [  START_W:0] width[FIELDS];
  logic [START_W-1:0] start[FIELDS];

  assign width[`MT_FIELD_HEADER] = (START_W + 1)'(`MT_HEADER_W);
  assign width[`MT_FIELD_TAG] = (START_W + 1)'(`MT_CNUM_W);
  assign width[`MT_FIELD_MODE] = (START_W + 1)'(`MT_MODE_W);
  assign width[`MT_FIELD_FLAGS] = (START_W + 1)'(`MT_FLAGS_W);
  assign width[`MT_FIELD_SUM] = (START_W + 1)'(`MT_SCODE_W);
  assign width[`MT_FIELD_POINTER] = (START_W + 1)'(`MT_POINTER_W);
  assign width[`MT_FIELD_PAYLOAD] = {1'b0, cfg_payload_cap};
  assign width[`MT_FIELD_CRC] = (START_W + 1)'(`MT_CRC_W);
  assign width[`MT_FIELD_REPORT] = (START_W + 1)'(REPORT_W);

  for (genvar kind = 0; kind < FIELDS; kind++) begin : g_start
    assign start[kind] = cfg_field_start[kind*START_W+:START_W];
  end

  // Settings and the chosen region held from reset on
  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_before;
  logic                  started;

  assign settings = {
    region,
    cfg_mode,
    cfg_latent_width,
    cfg_bc_n,
    cfg_out_links,
    cfg_train_count,
    cfg_header,
    cfg_idle_word,
    cfg_train_word,
    cfg_field_start,
    cfg_field_enable,
    cfg_payload_cap
  };

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    settings_before <= settings;
  end

  // Width of the mode's payload, for the table check's rule W <= P
  logic [10:0] mode_width;

  always @(*) begin
    case (cfg_mode)
      3'd1: mode_width = 11'(cfg_payload_cap);
      3'd2: mode_width = 11'(PAIR_W) * 11'(cfg_bc_n);
      3'd3: mode_width = 11'(`MT_STC_PAYLOAD_W);
      3'd4: mode_width = 11'(`MT_RAW_PAYLOAD_W);
      default: mode_width = 11'(LATENTS) * 11'(cfg_latent_width);
    endcase
  end

  // A table that passes the check. The buffer's payload is zero
  // from bit P up, as its own proofs show.
  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (settings == settings_before);
    end
    if (token_start) begin
      assume (since_start == 5'(SLOT));
    end
    assume (cfg_latent_width >= `MT_LW_MIN && cfg_latent_width <= `MT_LW_MAX);
    assume (cfg_bc_n >= `MT_BC_N_MIN && cfg_bc_n <= `MT_BC_N_MAX);
    assume (cfg_out_links >= `MT_OUT_LINKS_MIN && cfg_out_links <= MAX_LINKS);
    assume (cfg_field_enable[`MT_FIELD_PAYLOAD]);
    assume (mode_width <= 11'(cfg_payload_cap));
    if (cfg_field_enable[`MT_FIELD_CRC]) begin
      assume (start[`MT_FIELD_CRC] % 9'd16 == 9'd0);
    end
    for (int kind = 0; kind < FIELDS; kind++) begin
      if (cfg_field_enable[kind]) begin
        assume (11'(start[kind]) + 11'(width[kind]) <= 11'(cfg_out_links) * 11'(`MT_LINK_W));
      end
      for (int other = kind + 1; other < FIELDS; other++) begin
        if (cfg_field_enable[kind] && cfg_field_enable[other] && width[kind] != '0) begin
          assume (11'(start[kind]) + 11'(width[kind]) <= 11'(start[other]) ||
                  11'(start[other]) + 11'(width[other]) <= 11'(start[kind]));
        end
      end
    end
    if (tok_valid[TAKE_POS]) begin
      assume ((buf_payload >> cfg_payload_cap) == '0);
    end
  end

  // One flipped bit, in a cycle out of reset
  logic pulsed;

  always @(posedge clk) begin
    if (!started) begin
      pulsed <= 1'b0;
    end else begin
      pulsed <= pulsed | pulse;
    end
  end

  always @(*) begin
    if (pulse) begin
      assume (started && rst_n && !pulsed);
    end
  end

  // Bits where the two frames may differ: the region's report bit. The frame CRC field of a data
  // frame is left out, because the field proofs show that it is the CRC of the rest of its frame.
  logic               output_training;
  logic               report_on;
  logic [FRAME_W-1:0] report_bit;
  logic [FRAME_W-1:0] crc_field;
  logic [FRAME_W-1:0] frame_difference;

  assign report_on = cfg_field_enable[`MT_FIELD_REPORT];
  assign report_bit = report_on ? FRAME_W'(1) << (start[`MT_FIELD_REPORT] + 9'(region)) : '0;
  assign crc_field = cfg_field_enable[`MT_FIELD_CRC] && !output_training ?
      FRAME_W'(16'hFFFF) << start[`MT_FIELD_CRC] : '0;
  assign frame_difference = (m_link_data_a ^ m_link_data_b) & ~crc_field;

  // Frames that differ, at most one
  logic [1:0] differed;

  always @(posedge clk) begin
    if (!started) begin
      differed <= 2'd0;
    end else if (m_link_strobe_a && frame_difference != '0 && differed != 2'd3) begin
      differed <= differed + 1'b1;
    end
  end

  // Tokens a slot apart, the training runs alike, and the accumulators apart in the flipped bit
  // alone, until a data frame takes it
  logic                frame_training_reg;
  logic                take;
  logic                taken_difference;
  logic                difference_in_flight;
  logic [REPORT_W-1:0] acc_difference;

  always @(posedge clk) begin
    if (tok_valid[VALUE_POS]) begin
      frame_training_reg <= frame_training_a;
    end
    if (tok_valid[L-1]) begin
      output_training <= frame_training_reg;
    end
    if (!rst_n) begin
      taken_difference <= 1'b0;
    end else if (take) begin
      taken_difference <= acc_difference != '0;
    end
  end

  assign take = tok_valid[TAKE_POS] && !frame_training_reg;
  assign acc_difference = u_packer_a.report_acc_reg ^ u_packer_b.report_acc_reg;
  assign difference_in_flight = taken_difference && !frame_training_reg &&
      tok_valid[L:TAKE_POS+1] != '0;

  always @(*) begin
    if (started) begin
      for (int position = VALUE_POS + 1; position <= L; position++) begin
        if (tok_valid[position]) begin
          assert (since_start == 5'(position - VALUE_POS));
        end
      end
      assert (u_packer_a.train_left == u_packer_b.train_left);
      if (since_start != 5'(SLOT)) begin
        assert (u_packer_a.train_frame_reg == u_packer_b.train_frame_reg);
      end
      assert ((acc_difference & ~(REPORT_W'(1) << region)) == '0);
      assert (differed == 2'd0 || pulsed);
      assert (!taken_difference || pulsed);
      assert (acc_difference == '0 || (pulsed && differed == 2'd0 && !difference_in_flight));
      assert (!difference_in_flight || (pulsed && differed == 2'd0));
    end
  end

  // Outputs alike but for the allowed bits. Of the frame events only the four flag pulses are
  // compared: the self-check's pulse needs the CRC field to be right in both frames, which the
  // field proofs show.
  localparam int FLAG_EVENTS = `MT_FRAME_CLEAR_CRC_MISMATCH;

  always @(*) begin
    if (started) begin
      assert ((frame_difference & ~report_bit) == '0);
      assert (m_link_strobe_a == m_link_strobe_b);
      assert (frame_training_a == frame_training_b);
      assert (upset_a == upset_b);
      assert (FLAG_EVENTS'(frame_event_a) == FLAG_EVENTS'(frame_event_b));
      assert (differed <= 2'd1);
      if (m_link_strobe_a) begin
        assert ((frame_difference != '0) == (report_on && difference_in_flight));
        assert (((frame_difference & report_bit) != '0) == (report_on && difference_in_flight));
      end
    end
  end

endmodule
