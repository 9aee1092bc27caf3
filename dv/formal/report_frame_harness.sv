// Upset report of mt_packer against the frames. With SINGLE_PULSE, one region pulses in one cycle
// and exactly one data frame reports it; otherwise every data frame reports the regions that
// pulsed in its own window, and nothing else, and takes its window also with the field disabled.
// With COMMITS the table may change wherever a commit or a reset changes the pack group.
`include "mt_defs.vh"

module report_frame_harness #(
    parameter int MAX_LINKS    = 4,
    parameter bit SINGLE_PULSE = 1'b1,
    parameter bit COMMITS      = 1'b0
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
  localparam int SETTINGS_W = `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W +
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

  logic [           FRAME_W-1:0] m_link_data;
  logic                          m_link_strobe;
  logic                          frame_training;
  logic [`MT_FRAME_COUNTERS-1:0] frame_event;
  logic                          upset;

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

  // Settings and the chosen region of the cycle before
  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_before;
  logic [           1:0] region_before;
  logic                  reset_before;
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
    region_before <= region;
    reset_before <= !rst_n;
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

  // A table that passes the check, held from reset or, with COMMITS, changed only where the pack
  // group loads: by a commit, for use from position 58 of its target token, and by a reset.
  // Without COMMITS the single pulse needs the report field enabled. The buffer's payload is zero
  // from bit P up, as its own proofs show.
  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (region == region_before);
      if (!COMMITS || !(token_start || reset_before)) begin
        assume (settings == settings_before);
      end
    end
    if (token_start) begin
      assume (since_start == 5'(SLOT));
    end
    assume (cfg_latent_width >= `MT_LW_MIN && cfg_latent_width <= `MT_LW_MAX);
    assume (cfg_bc_n >= `MT_BC_N_MIN && cfg_bc_n <= `MT_BC_N_MAX);
    assume (cfg_out_links >= `MT_OUT_LINKS_MIN && cfg_out_links <= MAX_LINKS);
    assume (cfg_field_enable[`MT_FIELD_PAYLOAD]);
    assume (cfg_field_enable[`MT_FIELD_REPORT] || !SINGLE_PULSE || COMMITS);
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

  // One pulse of the chosen region, in a cycle out of reset, and none before or after it
  logic pulsed;

  always @(posedge clk) begin
    if (!started) begin
      pulsed <= 1'b0;
    end else begin
      pulsed <= pulsed | pulse;
    end
  end

  always @(*) begin
    if (SINGLE_PULSE) begin
      assume (upset_report[region] == pulse);
      if (pulse) begin
        assume (started && rst_n && !pulsed);
      end
    end else begin
      assume (!pulse);
    end
  end

  // Training flag of the token in 59 to 64, and the cycle in which a data frame takes its report
  logic frame_training_reg;
  logic take;

  always @(posedge clk) begin
    if (tok_valid[VALUE_POS]) begin
      frame_training_reg <= frame_training;
    end
  end

  assign take = tok_valid[TAKE_POS] && !frame_training_reg;

  // Expected report: the regions that pulsed since the previous data frame took its report, or
  // since reset, taken with the frame at 60 and carried with its token to the strobe
  logic [REPORT_W-1:0] window;
  logic [REPORT_W-1:0] frame_report;

  always @(posedge clk) begin
    if (!rst_n) begin
      window <= '0;
    end else begin
      window <= (take ? '0 : window) | upset_report;
    end
    if (take) begin
      frame_report <= window;
    end
  end

  // Report bits of the frame at the strobe
  logic [REPORT_W-1:0] sent_report;
  logic [REPORT_W-1:0] train_bits;

  assign sent_report = REPORT_W'(m_link_data >> start[`MT_FIELD_REPORT]);
  assign train_bits  = REPORT_W'({MAX_LINKS{cfg_train_word}} >> start[`MT_FIELD_REPORT]);

  // Data frames that reported the pulse in an enabled field, at most one ever
  logic [1:0] reported;
  logic       data_strobe;
  logic       report_enabled;

  assign data_strobe = m_link_strobe && !frame_training_reg;
  assign report_enabled = cfg_field_enable[`MT_FIELD_REPORT];

  always @(posedge clk) begin
    if (!started) begin
      reported <= 2'd0;
    end else if (data_strobe && report_enabled && sent_report[region] && reported != 2'd3) begin
      reported <= reported + 1'b1;
    end
  end

  // Tokens stay a slot apart, and the accumulator holds exactly the open window
  always @(*) begin
    if (started) begin
      for (int position = VALUE_POS + 1; position <= L; position++) begin
        if (tok_valid[position]) begin
          assert (since_start == 5'(position - VALUE_POS));
        end
      end
    end
    if (started) begin
      assert (u_packer.report_acc_reg == window);
    end
  end

  always @(*) begin
    if (started && m_link_strobe && cfg_field_enable[`MT_FIELD_REPORT]) begin
      if (frame_training_reg) begin
        assert (sent_report == train_bits);
      end else begin
        assert (sent_report == frame_report);
      end
    end
  end

  if (SINGLE_PULSE) begin : g_single
    logic owner;
    logic owner_in_flight;

    // The first data frame that takes its report after the pulse owns it
    always @(posedge clk) begin
      if (!rst_n) begin
        owner <= 1'b0;
      end else if (take) begin
        owner <= window[region];
      end
    end

    assign owner_in_flight = owner && !frame_training_reg && tok_valid[L:TAKE_POS+1] != '0;

    always @(*) begin
      if (started) begin
        assert (reported <= 2'd1);
        assert (reported == 2'd0 || pulsed);
        assert (!(window[region] && owner_in_flight));
        if (window[region] || owner_in_flight) begin
          assert (pulsed && reported == 2'd0);
        end
        if (data_strobe && report_enabled) begin
          assert (sent_report[region] == owner);
        end
      end
    end

    // Where the pulse went, exactly one of: pending in the accumulator or in its owner, carried by
    // the owner, dropped because the owner left with its field disabled, or cleared by a reset
    // before the owner left. A strobe in a reset cycle still sends its frame.
    if (COMMITS) begin : g_outcome
      logic       pending;
      logic [1:0] carried;
      logic [1:0] dropped;
      logic       lost;

      assign pending = window[region] || owner_in_flight;

      always @(posedge clk) begin
        if (!started) begin
          carried <= 2'd0;
          dropped <= 2'd0;
          lost <= 1'b0;
        end else if (data_strobe && owner) begin
          if (report_enabled) begin
            carried <= carried + (carried != 2'd3);
          end else begin
            dropped <= dropped + (dropped != 2'd3);
          end
        end else if (!rst_n && pending) begin
          lost <= 1'b1;
        end
      end

      always @(*) begin
        if (started) begin
          assert (reported == carried);
          assert (3'(pending) + 3'(carried) + 3'(dropped) + 3'(lost) == 3'(pulsed));
        end
      end
    end
  end

endmodule
