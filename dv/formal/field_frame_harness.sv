// Every enabled field of a data frame holds its own value at its start bits, in every mode, for a
// table that the packing table check passes. With CHECK_CRC set, the frame CRC field is checked
// instead, against the CRC of the frame bit by bit or, with CRC_BY_TREE, against the CRC trees.
`include "mt_defs.vh"

module field_frame_harness #(
    parameter int MAX_LINKS   = 4,
    parameter bit CHECK_CRC   = 1'b0,
    parameter bit CRC_BY_TREE = 1'b0
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    token_start,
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
    input logic [ `MT_BUF_PAYLOAD_W(MAX_LINKS)-1:0] buf_payload,
    input logic [               `MT_POINTER_W-1:0] buf_pointer,
    input logic                                    buf_trunc,
    input logic                                    buf_record,
    input logic                                    buf_record_cut,
    input logic [                `MT_REPORT_W-1:0] upset_report,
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
  localparam int FRAME_W = MAX_LINKS * `MT_LINK_W;
  localparam int BUF_W = `MT_BUF_PAYLOAD_W(MAX_LINKS);
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int PAIR_W = `MT_BC_PAIR_W;
  localparam int PAIRS = `MT_BC_N_MAX;
  localparam int DATA_W = `MT_RAW_PAYLOAD_W;
  localparam int VALUE_POS = `MT_TP_PACK;
  localparam int BUFFER_POS = `MT_TP_PAYLOAD;
  localparam int SETTINGS_W = `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W +
      `MT_TRAIN_COUNT_W + `MT_HEADER_W + 2 * `MT_LINK_W + FIELDS * (START_W + 1) + START_W;

  // Token line with starts at least one slot apart. The packer reads no position below
  // VALUE_POS, so tokens enter there.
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

  logic [FRAME_W-1:0] m_link_data;
  logic               m_link_strobe;
  logic               frame_training;
  logic [`MT_FRAME_COUNTERS-1:0] frame_event;
  logic               upset;

  mt_packer #(
      .MAX_LINKS(MAX_LINKS)
  ) u_packer (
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
      .m_link_data     (m_link_data),
      .m_link_strobe   (m_link_strobe),
      .frame_training  (frame_training),
      .frame_event     (frame_event),
      .upset           (upset)
  );

  // Module sum code from the Energy codes section: E below 8 as it is, else the leading one's
  // position less 2 and the three bits below it
  function automatic logic [`MT_SCODE_W-1:0] sum_code(input logic [`MT_SUM_W-1:0] energy);
    logic found;
    sum_code = energy[`MT_SCODE_W-1:0];
    found = 1'b0;
    for (int lead = `MT_SUM_W - 1; lead >= 3; lead--) begin
      if (!found && energy[lead]) begin
        found = 1'b1;
        sum_code = {5'(lead - 2), energy[lead-1-:3]};
      end
    end
  endfunction

  // Payload of the modes that do not take it from the buffer, zero above its width
  logic [DATA_W-1:0] data_payload;

  always @(*) begin
    data_payload = '0;
    case (cfg_mode)
      3'd2: begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          if (pair < int'(cfg_bc_n)) begin
            data_payload[pair*PAIR_W+:PAIR_W] = bc_payload[pair*PAIR_W+:PAIR_W];
          end
        end
      end
      3'd3: data_payload[`MT_STC_PAYLOAD_W-1:0] = stc_payload;
      3'd4: data_payload = raw_payload;
      default: begin
        for (int width = `MT_LW_MIN; width <= `MT_LW_MAX; width++) begin
          if (int'(cfg_latent_width) == width) begin
            for (int index = 0; index < LATENTS; index++) begin
              for (int bit_index = 0; bit_index < width; bit_index++) begin
                data_payload[index*width+bit_index] = latent[index*LATENT_W+bit_index];
              end
            end
          end
        end
      end
    endcase
  end

  // Values of the token's frame: the crossing's at VALUE_POS, the buffer's at BUFFER_POS
  logic [    `MT_CNUM_W-1:0] tag_value;
  logic [   `MT_SCODE_W-1:0] sum_value;
  logic                      link_value;
  logic                      zero_value;
  logic                      strobe_value;
  logic                      training_value;
  logic [       FRAME_W-1:0] data_value;
  logic [         BUF_W-1:0] buffer_value;
  logic [`MT_POINTER_W-1:0] buffer_pointer_value;
  logic                      trunc_value;
  logic                      record_value;
  logic                      cut_value;

  always @(posedge clk) begin
    if (tok_valid[VALUE_POS]) begin
      tag_value      <= crossing_number;
      sum_value      <= sum_code(module_sum);
      link_value     <= pack_link_err;
      zero_value     <= zero_sum;
      strobe_value   <= pack_strobe_err;
      training_value <= frame_training;
      data_value     <= data_payload[FRAME_W-1:0];
    end
    if (tok_valid[BUFFER_POS]) begin
      buffer_value         <= buf_payload;
      buffer_pointer_value <= buf_pointer;
      trunc_value          <= buf_trunc;
      record_value         <= buf_record;
      cut_value            <= buf_record_cut;
    end
  end

  // Upset report: the regions pulsed from the previous data frame's capture at BUFFER_POS, or
  // from the first cycle after reset, up to the cycle before this frame's capture. The
  // accumulator must hold exactly the regions of the open window, which also gives the induction
  // the packer's state that a window longer than the proof depth leaves free.
  logic [`MT_REPORT_W-1:0] window_regions;
  logic [`MT_REPORT_W-1:0] report_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_regions <= '0;
    end else if (tok_valid[BUFFER_POS] && !training_value) begin
      report_value   <= window_regions;
      window_regions <= upset_report;
    end else begin
      window_regions <= window_regions | upset_report;
    end
  end

  // Expected fields, from the tables of the Frame and Payloads sections
  logic                      auto_mode;
  logic                      record_frame;
  logic [    `MT_MODE_W-1:0] mode_expect;
  logic [   `MT_FLAGS_W-1:0] flags_expect;
  logic [`MT_POINTER_W-1:0] pointer_expect;
  logic [       FRAME_W-1:0] payload_expect;

  assign auto_mode = cfg_mode == 3'd6 || cfg_mode == 3'd7;
  assign record_frame = auto_mode && record_value;

  always @(*) begin
    mode_expect = cfg_mode;
    if (record_frame) begin
      mode_expect = 3'd6;
    end else if (cfg_mode == 3'd6) begin
      mode_expect = 3'd0;
    end else if (cfg_mode == 3'd7) begin
      mode_expect = 3'd5;
    end
  end

  assign flags_expect = {strobe_value, trunc_value || (record_frame && cut_value), zero_value, link_value};
  assign pointer_expect = cfg_mode == 3'd1 ? buffer_pointer_value : record_frame ? '0 : 9'h1FF;
  assign payload_expect = (cfg_mode == 3'd1 || record_frame) ? FRAME_W'(buffer_value) : data_value;

  // CRC-16 of the frame as it leaves: polynomial 0x1021, initial value 0xFFFF, frame bits from
  // 32 OUT_LINKS - 1 down to 0 with the field's own bits taken as 0
  logic [FRAME_W-1:0] crc_message;
  logic [       15:0] serial_crc;
  logic [       15:0] tree_crc;
  logic [       15:0] frame_crc;
  logic               feedback;

  always @(*) begin
    crc_message = m_link_data & ~(FRAME_W'(16'hFFFF) << cfg_field_start[`MT_FIELD_CRC*START_W+:START_W]) &
        ~({FRAME_W{1'b1}} << (11'd32 * 11'(cfg_out_links)));
    serial_crc = 16'hFFFF;
    for (int frame_bit = FRAME_W - 1; frame_bit >= 0; frame_bit--) begin
      if (frame_bit < 32 * int'(cfg_out_links)) begin
        feedback = serial_crc[15] ^ crc_message[frame_bit];
        serial_crc = {serial_crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
  end

  // The solver does not close the bitwise CRC against the packer's XOR trees. The trees alone are
  // checked against it in crc_tree_harness, and here they are a reference of their own.
  mt_crc_tree #(
      .MAX_LINKS(MAX_LINKS)
  ) u_reference (
      .frame    (crc_message),
      .out_links(cfg_out_links),
      .remainder(tree_crc)
  );

  assign frame_crc = CRC_BY_TREE ? tree_crc : serial_crc;

  // Field widths and expected values, kind k at index k
  logic [START_W:0] width[FIELDS];
  logic [FRAME_W-1:0] expect_value[FIELDS];
  logic [START_W-1:0] start[FIELDS];

  assign width[`MT_FIELD_HEADER] = (START_W + 1)'(`MT_HEADER_W);
  assign width[`MT_FIELD_TAG] = (START_W + 1)'(`MT_CNUM_W);
  assign width[`MT_FIELD_MODE] = (START_W + 1)'(`MT_MODE_W);
  assign width[`MT_FIELD_FLAGS] = (START_W + 1)'(`MT_FLAGS_W);
  assign width[`MT_FIELD_SUM] = (START_W + 1)'(`MT_SCODE_W);
  assign width[`MT_FIELD_POINTER] = (START_W + 1)'(`MT_POINTER_W);
  assign width[`MT_FIELD_PAYLOAD] = {1'b0, cfg_payload_cap};
  assign width[`MT_FIELD_CRC] = (START_W + 1)'(16);
  assign width[`MT_FIELD_REPORT] = (START_W + 1)'(`MT_REPORT_W);

  assign expect_value[`MT_FIELD_HEADER] = FRAME_W'(cfg_header);
  assign expect_value[`MT_FIELD_TAG] = FRAME_W'(tag_value);
  assign expect_value[`MT_FIELD_MODE] = FRAME_W'(mode_expect);
  assign expect_value[`MT_FIELD_FLAGS] = FRAME_W'(flags_expect);
  assign expect_value[`MT_FIELD_SUM] = FRAME_W'(sum_value);
  assign expect_value[`MT_FIELD_POINTER] = FRAME_W'(pointer_expect);
  assign expect_value[`MT_FIELD_PAYLOAD] = payload_expect;
  assign expect_value[`MT_FIELD_CRC] = FRAME_W'(frame_crc);
  assign expect_value[`MT_FIELD_REPORT] = FRAME_W'(report_value);

  for (genvar kind = 0; kind < FIELDS; kind++) begin : g_start
    assign start[kind] = cfg_field_start[kind*START_W+:START_W];
  end

  // Settings held from reset on
  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_before;
  logic                  started;

  assign settings = {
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

  // The table passes the check: settings in range, the mode's payload within P, no two enabled
  // fields on one bit and every enabled field inside the enabled links. The buffer's payload is
  // zero from bit P up, as its own proofs show.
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
    if (tok_valid[BUFFER_POS]) begin
      assume ((buf_payload >> cfg_payload_cap) == '0);
    end
  end

  always @(*) begin
    if (started) begin
      assert (u_packer.report_acc_reg == window_regions);
    end
  end

  // Each enabled field of a data frame, read back from the frame at its start bits
  always @(*) begin
    if (started && m_link_strobe && !training_value) begin
      for (int kind = 0; kind < FIELDS; kind++) begin
        if (cfg_field_enable[kind] && CHECK_CRC == (kind == `MT_FIELD_CRC)) begin
          assert (((m_link_data >> start[kind]) & ~({FRAME_W{1'b1}} << width[kind])) ==
                  expect_value[kind]);
        end
      end
    end
  end

endmodule
