// Output packer and framer. At position 58 we take the crossing's values and pick the payload of
// the mode, and at 60, once the payload buffer has answered, every field starts through its own
// log shifter, three shift bits per cycle up to 62. There the placed fields are ORed with the idle
// fill (or the whole frame is the training word), and at 63 sixteen XOR trees put the frame CRC
// into its half word on the way to the output register. A second set of trees checks the CRC in
// the output register and reports it with the frame's flags four cycles after the strobe. Between
// data frames we OR the upset regions into an accumulator that each data frame takes at 60.
`include "mt_defs.vh"

module mt_packer #(
    parameter MAX_LINKS = 13,
    parameter BUF_PAYLOAD_W = `MT_BUF_PAYLOAD_W(MAX_LINKS)
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 58 to 64 are used here
    input  wire [                         `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                    pack_strobe_err,
    input  wire                                    pack_link_err,
    input  wire                                    pack_train,
    input  wire [                  `MT_CNUM_W-1:0] crossing_number,
    input  wire [                   `MT_SUM_W-1:0] module_sum,
    input  wire                                    zero_sum,
    input  wire [`MT_LATENTS*`MT_LATENT_MAX_W-1:0] latent,
    input  wire [            `MT_BC_PAYLOAD_W-1:0] bc_payload,
    input  wire [           `MT_STC_PAYLOAD_W-1:0] stc_payload,
    input  wire [           `MT_RAW_PAYLOAD_W-1:0] raw_payload,
    input  wire [               BUF_PAYLOAD_W-1:0] buf_payload,
    input  wire [               `MT_POINTER_W-1:0] buf_pointer,
    input  wire                                    buf_trunc,
    input  wire                                    buf_record,
    input  wire                                    buf_record_cut,
    input  wire [                `MT_REPORT_W-1:0] upset_report,
    input  wire [                  `MT_MODE_W-1:0] cfg_mode,
    input  wire [                    `MT_LW_W-1:0] cfg_latent_width,
    input  wire [                  `MT_BC_N_W-1:0] cfg_bc_n,
    input  wire [             `MT_OUT_LINKS_W-1:0] cfg_out_links,
    input  wire [           `MT_TRAIN_COUNT_W-1:0] cfg_train_count,
    input  wire [                `MT_HEADER_W-1:0] cfg_header,
    input  wire [                  `MT_LINK_W-1:0] cfg_idle_word,
    input  wire [                  `MT_LINK_W-1:0] cfg_train_word,
    /* verilator lint_off UNUSEDSIGNAL */  // the CRC's start is a multiple of 16
    input  wire [      `MT_FIELDS*`MT_START_W-1:0] cfg_field_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  `MT_FIELDS-1:0] cfg_field_enable,
    input  wire [                 `MT_START_W-1:0] cfg_payload_cap,
    output wire [        MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    output wire                                    m_link_strobe,
    output wire                                    frame_training,
    output wire [          `MT_FRAME_COUNTERS-1:0] frame_event,
    output wire [                  `MT_CNUM_W-1:0] frame_crossing,
    output wire                                    upset
);

  localparam L = `MT_L;
  localparam LINK_W = `MT_LINK_W;
  localparam FRAME_W = MAX_LINKS * LINK_W;
  localparam CRC_W = `MT_CRC_W;
  localparam HALVES = FRAME_W / CRC_W;
  localparam HALF_INDEX_W = `MT_START_W - $clog2(`MT_CRC_ALIGN);
  localparam FRAME_COUNTERS = `MT_FRAME_COUNTERS;
  localparam EVENT_DELAY = `MT_FRAME_EVENT_DELAY;
  localparam START_W = `MT_START_W;
  localparam OUT_LINKS_W = `MT_OUT_LINKS_W;
  localparam TRAIN_COUNT_W = `MT_TRAIN_COUNT_W;
  localparam TAG_W = `MT_CNUM_W;
  localparam FLAGS_W = `MT_FLAGS_W;
  localparam SUM_W = `MT_SUM_W;
  localparam MANT_W = `MT_MANT_W;
  localparam SCODE_W = `MT_SCODE_W;
  localparam EXP_W = SCODE_W - MANT_W;
  localparam LATENTS = `MT_LATENTS;
  localparam LATENT_W = `MT_LATENT_MAX_W;
  localparam LW_W = `MT_LW_W;
  localparam LW_MIN = `MT_LW_MIN;
  localparam LW_MAX = `MT_LW_MAX;
  localparam LW_CHOICES = LW_MAX - LW_MIN + 1;
  localparam POINTER_W = `MT_POINTER_W;
  localparam [POINTER_W-1:0] POINTER_NONE = `MT_POINTER_NONE;
  localparam BC_N_W = `MT_BC_N_W;
  localparam PAIRS = `MT_BC_N_MAX;
  localparam PAIR_W = `MT_BC_PAIR_W;

  // Payload widths by mode
  localparam LATENT_PAYLOAD_W = LATENTS * LATENT_W;
  localparam BC_PAYLOAD_W = `MT_BC_PAYLOAD_W;
  localparam STC_PAYLOAD_W = `MT_STC_PAYLOAD_W;
  localparam RAW_PAYLOAD_W = `MT_RAW_PAYLOAD_W;

  // Payload of the modes taken at 58, as wide as the repeater's and cut to the frame because a
  // four-link frame holds at most 128 of its bits. The payload field is as wide as that or the
  // buffer's payload, whichever is wider.
  localparam PAYLOAD_W = RAW_PAYLOAD_W;
  localparam PLACED_PAYLOAD_W = PAYLOAD_W < FRAME_W ? PAYLOAD_W : FRAME_W;
  localparam WIDEST_PAYLOAD_W = PAYLOAD_W > BUF_PAYLOAD_W ? PAYLOAD_W : BUF_PAYLOAD_W;
  localparam FIELD_PAYLOAD_W = WIDEST_PAYLOAD_W < FRAME_W ? WIDEST_PAYLOAD_W : FRAME_W;

  // Token positions
  localparam VALUE_POS = `MT_TP_PACK;
  localparam LOW_POS = `MT_TP_PAYLOAD;
  localparam MID_POS = LOW_POS + 1;
  localparam FILL_POS = `MT_TP_FILL;
  localparam CRC_POS = `MT_TP_CRC;

  // Cycles after the strobe: the self-check reads the output register two cycles before the
  // event pulse, which leaves it one cycle for the trees and one for the compare.
  localparam CHECK_DELAY = EVENT_DELAY - 2;

  // Every kind but the CRC carries a value through a shifter. The CRC has no value before 63,
  // so it takes no room among the values and only covers its half word.
  localparam FIELDS = `MT_FIELDS;
  localparam REPORT_W = `MT_REPORT_W;

  function integer field_width;
    input integer kind;
    begin
      case (kind)
        `MT_FIELD_HEADER:  field_width = `MT_HEADER_W;
        `MT_FIELD_TAG:     field_width = `MT_CNUM_W;
        `MT_FIELD_MODE:    field_width = `MT_MODE_W;
        `MT_FIELD_FLAGS:   field_width = `MT_FLAGS_W;
        `MT_FIELD_SUM:     field_width = `MT_SCODE_W;
        `MT_FIELD_POINTER: field_width = `MT_POINTER_W;
        `MT_FIELD_PAYLOAD: field_width = FIELD_PAYLOAD_W;
        `MT_FIELD_REPORT:  field_width = `MT_REPORT_W;
        default:           field_width = 0;
      endcase
    end
  endfunction

  function integer field_offset;
    input integer kind;
    integer lower;
    begin
      field_offset = 0;
      for (lower = 0; lower < kind; lower = lower + 1) begin
        field_offset = field_offset + field_width(lower);
      end
    end
  endfunction

  localparam VALUES_W = field_offset(FIELDS);

  // Training run
  wire [TRAIN_COUNT_W-1:0] train_left;
  wire [TRAIN_COUNT_W-1:0] train_owed;
  wire [TRAIN_COUNT_W-1:0] train_left_next;
  wire                     train_frame_next;

  // A new output link reset restarts the run with the count of its own crossing. A commit
  // during a run changes the training word of the frames still owed but not their number.
  assign train_owed = pack_train ? cfg_train_count : train_left;
  assign train_frame_next = |train_owed;
  assign train_left_next = train_frame_next ? train_owed - 1'b1 : {TRAIN_COUNT_W{1'b0}};

  mt_tmr_reg #(
      .WIDTH      (TRAIN_COUNT_W),
      .RESET_VALUE({TRAIN_COUNT_W{1'b0}})
  ) u_train_left (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[VALUE_POS]),
      .d       (train_left_next),
      .q       (train_left),
      .mismatch(upset)
  );

  // Module sum energy code
  wire [SCODE_W-1:0] sum_code_next;

  mt_energy_code #(
      .VALUE_W(SUM_W),
      .EXP_W  (EXP_W)
  ) u_sum_code (
      .value(module_sum),
      .code (sum_code_next)
  );

  // Latents side by side at LW bits each
  wire    [LW_CHOICES*LATENT_PAYLOAD_W-1:0] latents_by_width;
  reg     [           LATENT_PAYLOAD_W-1:0] latent_payload;
  integer                                   choice;

  genvar width;
  genvar index;
  generate
    for (width = LW_MIN; width <= LW_MAX; width = width + 1) begin : g_width
      localparam [LW_W-1:0] WIDTH_CODE = width;
      localparam USED_W = LATENTS * width;
      wire [LATENT_PAYLOAD_W-1:0] packed_latents;

      for (index = 0; index < LATENTS; index = index + 1) begin : g_latent
        assign packed_latents[index*width+:width] = latent[index*LATENT_W+:width];
      end
      if (USED_W < LATENT_PAYLOAD_W) begin : g_fill
        assign packed_latents[LATENT_PAYLOAD_W-1:USED_W] = {(LATENT_PAYLOAD_W - USED_W) {1'b0}};
      end

      assign latents_by_width[(width-LW_MIN)*LATENT_PAYLOAD_W+:LATENT_PAYLOAD_W] =
          {LATENT_PAYLOAD_W{cfg_latent_width == WIDTH_CODE}} & packed_latents;
    end
  endgenerate

  always @(*) begin
    latent_payload = {LATENT_PAYLOAD_W{1'b0}};
    for (choice = 0; choice < LW_CHOICES; choice = choice + 1) begin
      latent_payload = latent_payload | latents_by_width[choice*LATENT_PAYLOAD_W+:LATENT_PAYLOAD_W];
    end
  end

  // Best-choice pairs below N
  wire [BC_PAYLOAD_W-1:0] bc_kept;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam [BC_N_W-1:0] PAIR_INDEX = pair;

      assign bc_kept[pair*PAIR_W+:PAIR_W] =
          {PAIR_W{cfg_bc_n > PAIR_INDEX}} & bc_payload[pair*PAIR_W+:PAIR_W];
    end
  endgenerate

  // Payload of the mode, zero above its width
  //
  // Threshold-sum takes its bits from the payload buffer at position 60, and the unused codes
  // give an empty payload.
  /* verilator lint_off UNUSEDSIGNAL */  // a small frame never places the top bits
  reg [PAYLOAD_W-1:0] payload_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    payload_next = {PAYLOAD_W{1'b0}};
    case (cfg_mode)
      `MT_MODE_ENCODER, `MT_MODE_ENCODER_B, `MT_MODE_AUTO, `MT_MODE_AUTO_B: begin
        payload_next[LATENT_PAYLOAD_W-1:0] = latent_payload;
      end
      `MT_MODE_BEST_CHOICE: begin
        payload_next[BC_PAYLOAD_W-1:0] = bc_kept;
      end
      `MT_MODE_STC: begin
        payload_next[STC_PAYLOAD_W-1:0] = stc_payload;
      end
      `MT_MODE_REPEATER: begin
        payload_next[RAW_PAYLOAD_W-1:0] = raw_payload;
      end
      default: begin
        payload_next = {PAYLOAD_W{1'b0}};
      end
    endcase
  end

  // Value stage
  reg [           TAG_W-1:0] tag_reg;
  reg                        link_err_reg;
  reg                        zero_sum_reg;
  reg                        strobe_err_reg;
  reg                        train_frame_reg;
  reg                        threshold_reg;
  reg [         SCODE_W-1:0] sum_code_reg;
  reg [PLACED_PAYLOAD_W-1:0] payload_reg;

  always @(posedge clk) begin
    if (tok_valid[VALUE_POS]) begin
      tag_reg         <= crossing_number;
      link_err_reg    <= pack_link_err;
      zero_sum_reg    <= zero_sum;
      strobe_err_reg  <= pack_strobe_err;
      train_frame_reg <= train_frame_next;
      threshold_reg   <= cfg_mode == `MT_MODE_THRESHOLD;
      sum_code_reg    <= sum_code_next;
      payload_reg     <= payload_next[PLACED_PAYLOAD_W-1:0];
    end
  end

  // Buffer outputs at position 60
  //
  // The truncation flag is taken in every mode, because the buffer also raises it in the first
  // frame after a commit that leaves the threshold-sum mode. Outside that mode and the record
  // frames of the automatic modes the buffer's pointer and bits are ignored.
  reg  [FIELD_PAYLOAD_W-1:0] payload_value;
  wire [      POINTER_W-1:0] pointer_value;
  wire                       auto_mode;
  wire                       record_frame;

  assign auto_mode = (cfg_mode == `MT_MODE_AUTO) | (cfg_mode == `MT_MODE_AUTO_B);
  assign record_frame = auto_mode & buf_record;

  always @(*) begin
    payload_value = {FIELD_PAYLOAD_W{1'b0}};
    if (threshold_reg | record_frame) begin
      payload_value[BUF_PAYLOAD_W-1:0] = buf_payload;
    end else begin
      payload_value[PLACED_PAYLOAD_W-1:0] = payload_reg;
    end
  end

  assign pointer_value = threshold_reg ? buf_pointer :
      record_frame ? {POINTER_W{1'b0}} : POINTER_NONE;

  // Mode field: the latents of the automatic modes name their topology
  reg [`MT_MODE_W-1:0] mode_value;

  always @(*) begin
    if (record_frame) begin
      mode_value = `MT_FRAME_MODE_RECORD;
    end else if (cfg_mode == `MT_MODE_AUTO) begin
      mode_value = `MT_MODE_ENCODER;
    end else if (cfg_mode == `MT_MODE_AUTO_B) begin
      mode_value = `MT_MODE_ENCODER_B;
    end else begin
      mode_value = cfg_mode;
    end
  end

  // Error flags
  wire [FLAGS_W-1:0] flags;

  assign flags[`MT_FLAG_LINK] = link_err_reg;
  assign flags[`MT_FLAG_ZERO_SUM] = zero_sum_reg;
  assign flags[`MT_FLAG_TRUNC] = buf_trunc | (record_frame & buf_record_cut);
  assign flags[`MT_FLAG_STROBE] = strobe_err_reg;

  // Upset report
  //
  // A training frame leaves the regions in the accumulator for the next data frame. A data frame
  // takes them even with its field disabled, so the enable changes nothing but the field's bits.
  wire                report_take;
  reg  [REPORT_W-1:0] report_acc_reg;

  assign report_take = tok_valid[LOW_POS] & !train_frame_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_acc_reg <= {REPORT_W{1'b0}};
    end else begin
      report_acc_reg <= (report_take ? {REPORT_W{1'b0}} : report_acc_reg) | upset_report;
    end
  end

  // Field values, kind 0 in the low bits
  wire [VALUES_W-1:0] field_value;

  assign field_value = {
    report_acc_reg,
    payload_value,
    pointer_value,
    sum_code_reg,
    flags,
    mode_value,
    tag_reg,
    cfg_header
  };

  // Placement and coverage of each field
  //
  // The shifters, the coverage, the CRC masks and the self-check read the table straight from
  // the active copy. The pack group is copied only at position 58 of a commit token, when the
  // previous token is at 71 or later and the self-check has read its frame, so the table never
  // changes under a frame in flight.
  wire [FIELDS*FRAME_W-1:0] field_placed;
  wire [FIELDS*FRAME_W-1:0] field_cover;

  genvar kind;
  generate
    for (kind = 0; kind < FIELDS; kind = kind + 1) begin : g_field
      if (kind == `MT_FIELD_CRC) begin : g_crc
        assign field_placed[kind*FRAME_W+:FRAME_W] = {FRAME_W{1'b0}};
        assign field_cover[kind*FRAME_W+:FRAME_W]  = {FRAME_W{1'b0}};
      end else begin : g_placed
        localparam VALUE_W = field_width(kind);
        localparam OFFSET = field_offset(kind);
        localparam [START_W-1:0] FIXED_WIDTH = VALUE_W[START_W-1:0];
        wire               enable;
        wire [VALUE_W-1:0] enabled_value;
        wire [START_W-1:0] cover_width;

        assign enable = cfg_field_enable[kind];
        assign enabled_value = field_value[OFFSET+:VALUE_W] & {VALUE_W{enable}};

        mt_field_place #(
            .VALUE_W(VALUE_W),
            .FRAME_W(FRAME_W)
        ) u_place (
            .clk     (clk),
            .low_load(tok_valid[LOW_POS]),
            .mid_load(tok_valid[MID_POS]),
            .value   (enabled_value),
            .start   (cfg_field_start[kind*START_W+:START_W]),
            .placed  (field_placed[kind*FRAME_W+:FRAME_W])
        );

        if (kind == `MT_FIELD_PAYLOAD) begin : g_payload_width
          assign cover_width = cfg_payload_cap;
        end else begin : g_fixed_width
          assign cover_width = FIXED_WIDTH;
        end

        mt_field_cover #(
            .MAX_LINKS(MAX_LINKS)
        ) u_cover (
            .enable (enable),
            .start  (cfg_field_start[kind*START_W+:START_W]),
            .width  (cover_width),
            .covered(field_cover[kind*FRAME_W+:FRAME_W])
        );
      end
    end
  endgenerate

  // CRC half word and message mask
  //
  // A valid table starts the CRC on a multiple of 16, so we decode only the half-word index and
  // ignore the low start bits. The message is every bit of the enabled links but the CRC's own.
  wire                    crc_enable;
  wire [HALF_INDEX_W-1:0] crc_half_index;
  wire [      HALVES-1:0] crc_half;
  wire [     FRAME_W-1:0] crc_field_bits;
  wire [     FRAME_W-1:0] link_enabled_bits;
  wire [     FRAME_W-1:0] crc_message_mask;

  assign crc_enable = cfg_field_enable[`MT_FIELD_CRC];
  assign crc_half_index = cfg_field_start[`MT_FIELD_CRC*START_W+START_W-1-:HALF_INDEX_W];

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam [HALF_INDEX_W-1:0] HALF_CODE = half;

      assign crc_half[half] = crc_enable & (crc_half_index == HALF_CODE);
      assign crc_field_bits[half*CRC_W+:CRC_W] = {CRC_W{crc_half[half]}};
    end
  endgenerate

  assign crc_message_mask = link_enabled_bits & ~crc_field_bits;

  // Placed fields and coverage mask
  reg     [FRAME_W-1:0] placed_next;
  reg     [FRAME_W-1:0] cover_next;
  integer               field;

  always @(*) begin
    placed_next = {FRAME_W{1'b0}};
    cover_next  = crc_field_bits;
    for (field = 0; field < FIELDS; field = field + 1) begin
      placed_next = placed_next | field_placed[field*FRAME_W+:FRAME_W];
      cover_next  = cover_next | field_cover[field*FRAME_W+:FRAME_W];
    end
  end

  // Idle and training words
  wire [FRAME_W-1:0] idle_frame;
  wire [FRAME_W-1:0] train_frame;

  genvar link;
  generate
    for (link = 0; link < MAX_LINKS; link = link + 1) begin : g_link
      localparam [OUT_LINKS_W-1:0] LINK_INDEX = link;
      wire enabled;

      assign enabled = LINK_INDEX < cfg_out_links;
      assign link_enabled_bits[link*LINK_W+:LINK_W] = {LINK_W{enabled}};
      assign idle_frame[link*LINK_W+:LINK_W] = cfg_idle_word;
      assign train_frame[link*LINK_W+:LINK_W] = enabled ? cfg_train_word : cfg_idle_word;
    end
  endgenerate

  // Fill at 62
  //
  // The uncovered bits and both words are pack-group constants, so the idle fill is a static
  // vector ORed beside the placed fields, and the training frame is picked here as well. That
  // leaves position 63 to the CRC alone.
  wire [FRAME_W-1:0] idle_fill;
  wire [FRAME_W-1:0] frame_next;
  reg  [FRAME_W-1:0] frame_reg;

  assign idle_fill  = idle_frame & ~cover_next;
  assign frame_next = train_frame_reg ? train_frame : placed_next | idle_fill;

  always @(posedge clk) begin
    if (tok_valid[FILL_POS]) begin
      frame_reg <= frame_next;
    end
  end

  // Frame CRC at 63
  //
  // The CRC bits of frame_reg are zero in a data frame, because no field is placed there and the
  // fill leaves them out, so the remainder is simply ORed in.
  wire [FRAME_W-1:0] crc_message;
  wire [  CRC_W-1:0] crc_remainder;
  wire [FRAME_W-1:0] crc_enable_bits;
  wire [FRAME_W-1:0] crc_placed;

  assign crc_message = frame_reg & crc_message_mask;

  mt_crc_tree #(
      .MAX_LINKS(MAX_LINKS)
  ) u_crc (
      .frame    (crc_message),
      .out_links(cfg_out_links),
      .remainder(crc_remainder)
  );

  assign crc_enable_bits = crc_field_bits & {FRAME_W{!train_frame_reg}};
  assign crc_placed = {HALVES{crc_remainder}} & crc_enable_bits;

  // Output register
  reg [FRAME_W-1:0] link_data_reg;
  reg               checked_reg;
  reg [FLAGS_W-1:0] event_flags_reg;
  reg [  TAG_W-1:0] frame_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_data_reg <= {FRAME_W{1'b0}};
    end else if (tok_valid[CRC_POS]) begin
      link_data_reg <= frame_reg | crc_placed;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[CRC_POS]) begin
      checked_reg     <= crc_enable & !train_frame_reg;
      event_flags_reg <= train_frame_reg ? {FLAGS_W{1'b0}} : flags;
      frame_tag_reg   <= tag_reg;
    end
  end

  assign m_link_data = link_data_reg;
  assign frame_crossing = frame_tag_reg;

  // Frame age after the strobe, bit k high in cycle S + k
  reg  [EVENT_DELAY-2:0] event_line_reg;
  wire [EVENT_DELAY-1:0] frame_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_line_reg <= {(EVENT_DELAY - 1) {1'b0}};
    end else begin
      event_line_reg <= frame_age[EVENT_DELAY-2:0];
    end
  end

  assign frame_age = {event_line_reg, tok_valid[L]};

  // Output self-check
  //
  // The check reads link_data_reg as late as the event delay allows, so that a flip there is
  // seen up to the end of cycle S + 2. It has trees of its own and shares only the static masks
  // with the generator.
  wire    [FRAME_W-1:0] check_message;
  wire    [  CRC_W-1:0] check_remainder;
  reg     [  CRC_W-1:0] check_field;
  reg     [  CRC_W-1:0] check_syndrome_reg;
  integer               check_half;

  assign check_message = link_data_reg & crc_message_mask;

  mt_crc_tree #(
      .MAX_LINKS(MAX_LINKS)
  ) u_check (
      .frame    (check_message),
      .out_links(cfg_out_links),
      .remainder(check_remainder)
  );

  always @(*) begin
    check_field = {CRC_W{1'b0}};
    for (check_half = 0; check_half < HALVES; check_half = check_half + 1) begin
      check_field = check_field |
          ({CRC_W{crc_half[check_half]}} & link_data_reg[check_half*CRC_W+:CRC_W]);
    end
  end

  always @(posedge clk) begin
    if (frame_age[CHECK_DELAY]) begin
      check_syndrome_reg <= check_remainder ^ check_field;
    end
  end

  // Frame events
  //
  // The pulses are datapath, but we reset them so that no count comes out of a random start,
  // and every pulse needs the frame's own age bit.
  wire [FRAME_COUNTERS-1:0] frame_event_next;
  reg  [FRAME_COUNTERS-1:0] frame_event_reg;

  assign frame_event_next[`MT_FRAME_CLEAR_LINK_ERR] = event_flags_reg[`MT_FLAG_LINK];
  assign frame_event_next[`MT_FRAME_CLEAR_ZERO_SUM] = event_flags_reg[`MT_FLAG_ZERO_SUM];
  assign frame_event_next[`MT_FRAME_CLEAR_TRUNC] = event_flags_reg[`MT_FLAG_TRUNC];
  assign frame_event_next[`MT_FRAME_CLEAR_STROBE_ERR] = event_flags_reg[`MT_FLAG_STROBE];
  assign frame_event_next[`MT_FRAME_CLEAR_CRC_MISMATCH] = checked_reg & (|check_syndrome_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_event_reg <= {FRAME_COUNTERS{1'b0}};
    end else begin
      frame_event_reg <= frame_event_next & {FRAME_COUNTERS{frame_age[EVENT_DELAY-1]}};
    end
  end

  assign frame_event = frame_event_reg;

  // Training flag for the payload buffer, with the token at position 58
  assign frame_training = tok_valid[VALUE_POS] & train_frame_next;

  // The strobe is the voted token line itself, not a flop of ours, so a single upset can
  // neither drop a frame strobe nor add one.
  assign m_link_strobe = tok_valid[L];

endmodule
