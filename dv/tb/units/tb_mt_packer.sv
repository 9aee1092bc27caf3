// Unit testbench of the packer and framer
`include "mt_defs.vh"

module tb_mt_packer;

  parameter int MAX_LINKS = 13;
  parameter int SEED = 1;
  parameter int RANDOM_TOKENS = 800;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINE = L + SLOT;
  localparam int PACK_POS = `MT_TP_PACK;
  localparam int BUF_POS = `MT_TP_PAYLOAD;
  localparam int LINK_W = `MT_LINK_W;
  localparam int FRAME_W = MAX_LINKS * LINK_W;
  localparam int FIELDS = `MT_FIELDS;
  localparam int START_W = `MT_START_W;
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int LATENT_BITS = LATENTS * LATENT_W;
  localparam int PAIR_W = `MT_BC_PAIR_W;
  localparam int BC_BITS = `MT_BC_PAYLOAD_W;
  localparam int STC_BITS = `MT_STC_PAYLOAD_W;
  localparam int RAW_BITS = `MT_RAW_PAYLOAD_W;
  localparam int BUF_BITS = `MT_BUF_PAYLOAD_W(MAX_LINKS);
  localparam int RECORD_MIN = `MT_REC_EMPTY_W;
  localparam logic [8:0] POINTER_NONE = `MT_POINTER_NONE;
  localparam int SUM_MAX = 23_581_440;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int MAX_GAP = 25;
  localparam int CRC_W = `MT_CRC_W;
  localparam int CRC_FIELD = `MT_FIELD_CRC;
  localparam int EVENTS = `MT_FRAME_COUNTERS;
  localparam int EVENT_DELAY = `MT_FRAME_EVENT_DELAY;
  // The self-check reads the output register in this cycle after the strobe, so a flip up to
  // then is counted and a later one is not
  localparam int CHECK_AGE = EVENT_DELAY - 2;
  localparam int MISMATCH = `MT_FRAME_CLEAR_CRC_MISMATCH;
  localparam int REPORT_W = `MT_REPORT_W;
  localparam int REPORT_FIELD = `MT_FIELD_REPORT;
  // A frame's pulse plan covers the cycles from two before its capture at position 60 on
  localparam int PLAN_CYCLES = 16;
  localparam int PLAN_LEAD = 2;

  typedef logic [FRAME_W-1:0] frame_t;

  typedef struct packed {
    logic [2:0]                      mode;
    logic [3:0]                      latent_width;
    logic [4:0]                      bc_n;
    logic [3:0]                      out_links;
    logic [7:0]                      train_count;
    logic [7:0]                      header;
    logic [31:0]                     idle_word;
    logic [31:0]                     train_word;
    logic [FIELDS*START_W-1:0]       field_start;
    logic [FIELDS-1:0]               field_enable;
    logic [8:0]                      payload_cap;
    logic                            strobe_err;
    logic                            link_err;
    logic                            train;
    logic [11:0]                     crossing;
    logic [24:0]                     module_sum;
    logic                            zero_sum;
    logic [LATENT_BITS-1:0]          latent;
    logic [BC_BITS-1:0]              bc;
    logic [STC_BITS-1:0]             stc;
    logic [RAW_BITS-1:0]             raw;
    logic [BUF_BITS-1:0]             buf_payload;
    logic [8:0]                      buf_pointer;
    logic                            buf_trunc;
    logic                            buf_record;
    logic                            buf_record_cut;
    logic [PLAN_CYCLES*REPORT_W-1:0] report_plan;
    logic                            report_known;
    logic [REPORT_W-1:0]             report_hand;
    logic [REPORT_W-1:0]             report;
  } stimulus_t;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           start = 1'b0;
  logic      [            LINE:0] line_reg = '0;
  logic                           pack_strobe_err = 1'b0;
  logic                           pack_link_err = 1'b0;
  logic                           pack_train = 1'b0;
  logic      [              11:0] crossing_number = '0;
  logic      [              24:0] module_sum = '0;
  logic                           zero_sum = 1'b0;
  logic      [   LATENT_BITS-1:0] latent = '0;
  logic      [       BC_BITS-1:0] bc_payload = '0;
  logic      [      STC_BITS-1:0] stc_payload = '0;
  logic      [      RAW_BITS-1:0] raw_payload = '0;
  logic      [      BUF_BITS-1:0] buf_payload = '0;
  logic      [               8:0] buf_pointer = '0;
  logic                           buf_trunc = 1'b0;
  logic                           buf_record = 1'b0;
  logic                           buf_record_cut = 1'b0;
  logic      [               2:0] cfg_mode = '0;
  logic      [               3:0] cfg_latent_width = 4'd5;
  logic      [               4:0] cfg_bc_n = 5'd16;
  logic      [               3:0] cfg_out_links = 4'd4;
  logic      [               7:0] cfg_train_count = 8'd4;
  logic      [               7:0] cfg_header = 8'hA5;
  logic      [              31:0] cfg_idle_word = '0;
  logic      [              31:0] cfg_train_word = 32'hAAAA_AAAA;
  logic      [FIELDS*START_W-1:0] cfg_field_start = '0;
  logic      [        FIELDS-1:0] cfg_field_enable = '0;
  logic      [               8:0] cfg_payload_cap = 9'd80;
  frame_t                         m_link_data;
  logic                           m_link_strobe;
  logic                           frame_training;
  logic      [        EVENTS-1:0] frame_event;
  logic      [              11:0] frame_crossing;
  logic                           upset;
  logic      [      REPORT_W-1:0] upset_report = '0;

  stimulus_t                      pending                        [       $];
  stimulus_t                      buffered                       [       $];
  frame_t                         expected                       [       $];
  bit                             expected_training              [       $];
  frame_t                         current;
  stimulus_t                      expected_stimulus              [       $];
  logic      [        EVENTS-1:0] expected_events                [       $];
  bit                             expected_checked               [       $];
  stimulus_t                      current_stimulus;
  logic      [        EVENTS-1:0] current_events = '0;
  bit                             current_checked;
  bit                             framed = 1'b0;
  int                             tokens_total;
  int                             tokens_sent = 0;
  int                             train_end = 0;
  int                             frames_checked = 0;
  int                             cycles_checked = 0;
  int                             training_frames = 0;
  int                             tables = 0;
  int                             mode_frames                    [       8];
  int                             record_frames = 0;
  int                             cut_record_frames = 0;
  int                             errors = 0;
  bit                             flips_on = 1'b0;
  int                             flip_age = 0;
  bit                             flip_held = 1'b0;
  frame_t                         flipped;
  int                             flips_counted = 0;
  int                             flips_uncounted = 0;
  int                             crc_frames = 0;
  int                             crc_frames_at_zero = 0;
  int                             crc_frames_high = 0;
  int                             crc_frames_last = 0;
  int                             crc_links                      [int];
  int                             events_seen                    [  EVENTS];
  stimulus_t                      taken                          [       $];
  bit                             taken_training                 [       $];
  logic      [      REPORT_W-1:0] report_schedule                [       $];
  logic      [      REPORT_W-1:0] report_log                     [int];
  int                             cycle_now = 0;
  int                             window_first = 0;
  bit                             report_noise = 1'b0;
  bit                             noise_armed = 1'b0;
  bit                             report_after_training = 1'b0;
  int                             report_frames = 0;
  int                             report_frames_last = 0;
  int                             report_frames_by_crc = 0;
  int                             report_frames_carried = 0;
  int                             report_frames_hidden = 0;
  int                             report_bits_seen               [REPORT_W];
  int                             frames_taken = 0;

  always #1 clk = ~clk;

  mt_packer #(
      .MAX_LINKS(MAX_LINKS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tok_valid       (line_reg[L:0]),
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
      .frame_crossing  (frame_crossing),
      .upset           (upset)
  );

  // Reference frame builder

  function automatic logic [7:0] energy_code(input int energy);
    int lead = 0;
    if (energy < 8) return 8'(energy);
    while ((energy >> (lead + 1)) != 0) lead++;
    return 8'(((lead - 2) << 3) | ((energy >> (lead - 3)) - 8));
  endfunction

  function automatic int field_width(input stimulus_t s, input int kind);
    case (kind)
      0: return 8;
      1: return 12;
      2: return 3;
      3: return 4;
      4: return 8;
      5: return 9;
      CRC_FIELD: return CRC_W;
      REPORT_FIELD: return REPORT_W;
      default: return int'(s.payload_cap);
    endcase
  endfunction

  function automatic bit auto_mode(input stimulus_t s);
    return s.mode == `MT_MODE_AUTO || s.mode == `MT_MODE_AUTO_B;
  endfunction

  // A frame of the automatic modes that carries its crossing's record
  function automatic bit record_frame(input stimulus_t s);
    return auto_mode(s) && s.buf_record;
  endfunction

  // Mode field of the frame's payload
  function automatic logic [2:0] mode_field(input stimulus_t s);
    if (record_frame(s)) return 3'd6;
    if (s.mode == `MT_MODE_AUTO) return `MT_MODE_ENCODER;
    if (s.mode == `MT_MODE_AUTO_B) return `MT_MODE_ENCODER_B;
    return s.mode;
  endfunction

  // Payload width W of the mode
  function automatic int payload_width(input stimulus_t s);
    if (record_frame(s)) return int'(s.payload_cap);
    case (s.mode)
      `MT_MODE_ENCODER, `MT_MODE_ENCODER_B, `MT_MODE_AUTO, `MT_MODE_AUTO_B:
      return LATENTS * int'(s.latent_width);
      `MT_MODE_THRESHOLD: return int'(s.payload_cap);
      `MT_MODE_BEST_CHOICE: return PAIR_W * int'(s.bc_n);
      `MT_MODE_STC: return STC_BITS;
      `MT_MODE_REPEATER: return RAW_BITS;
      default: return 0;
    endcase
  endfunction

  function automatic bit payload_bit(input stimulus_t s, input int i);
    int lw = int'(s.latent_width);
    if (i >= payload_width(s)) return 1'b0;
    if (record_frame(s)) return (i < BUF_BITS) ? s.buf_payload[i] : 1'b0;
    case (s.mode)
      `MT_MODE_ENCODER, `MT_MODE_ENCODER_B, `MT_MODE_AUTO, `MT_MODE_AUTO_B:
      return s.latent[(i/lw)*LATENT_W+(i%lw)];
      `MT_MODE_BEST_CHOICE: return s.bc[i];
      `MT_MODE_STC: return s.stc[i];
      `MT_MODE_THRESHOLD: return (i < BUF_BITS) ? s.buf_payload[i] : 1'b0;
      default: return s.raw[i];
    endcase
  endfunction

  function automatic bit field_bit(input stimulus_t s, input int kind, input int i);
    logic [7:0] code;
    logic [3:0] flags;
    logic [2:0] mode;
    code = energy_code(int'(s.module_sum));
    flags = {
      s.strobe_err, s.buf_trunc || record_frame(s) && s.buf_record_cut, s.zero_sum, s.link_err
    };
    mode = mode_field(s);
    case (kind)
      0: return s.header[i];
      1: return s.crossing[i];
      2: return mode[i];
      3: return flags[i];
      4: return code[i];
      5: begin
        if (s.mode == `MT_MODE_THRESHOLD) return s.buf_pointer[i];
        return record_frame(s) ? 1'b0 : POINTER_NONE[i];
      end
      CRC_FIELD: return 1'b0;
      REPORT_FIELD: return s.report[i];
      default: return payload_bit(s, i);
    endcase
  endfunction

  // Frame CRC from its definition: the message bits from 32 OUT_LINKS - 1 down to 0 with the
  // field's own bits as 0, through a CRC-16 register (0x1021, initial value 0xFFFF)
  function automatic logic [CRC_W-1:0] frame_crc(input frame_t frame, input int out_links,
                                                 input int crc_start);
    logic [CRC_W-1:0] register = 16'hFFFF;
    bit message[$];
    for (int b = 32 * out_links - 1; b >= 0; b--) begin
      message.push_back((b >= crc_start && b < crc_start + CRC_W) ? 1'b0 : frame[b]);
    end
    foreach (message[i]) begin
      bit top = register[CRC_W-1];
      register = register << 1;
      if (top ^ message[i]) register = register ^ 16'h1021;
    end
    return register;
  endfunction

  function automatic int crc_start(input stimulus_t s);
    return int'(s.field_start[CRC_FIELD*START_W+:START_W]);
  endfunction

  // The CRC field of a data frame disagrees with the CRC of the rest of the frame
  function automatic bit crc_wrong(input frame_t frame, input stimulus_t s);
    return frame[crc_start(s)+:CRC_W] != frame_crc(frame, int'(s.out_links), crc_start(s));
  endfunction

  // Frame events in FRAME_COUNTER_CLEAR bit order, before any flip
  function automatic logic [EVENTS-1:0] frame_events(input stimulus_t s, input bit training);
    logic [EVENTS-1:0] events = '0;
    if (training) return events;
    events[`MT_FRAME_CLEAR_LINK_ERR] = s.link_err;
    events[`MT_FRAME_CLEAR_ZERO_SUM] = s.zero_sum;
    events[`MT_FRAME_CLEAR_TRUNC] = s.buf_trunc || record_frame(s) && s.buf_record_cut;
    events[`MT_FRAME_CLEAR_STROBE_ERR] = s.strobe_err;
    return events;
  endfunction

  function automatic frame_t reference(input stimulus_t s, input bit training);
    frame_t frame = '0;
    bit covered[FRAME_W];
    for (int b = 0; b < FRAME_W; b++) covered[b] = 1'b0;
    for (int kind = 0; kind < FIELDS; kind++) begin
      int first = int'(s.field_start[kind*START_W+:START_W]);
      if (!s.field_enable[kind]) continue;
      for (int i = 0; i < field_width(s, kind); i++) begin
        int b = first + i;
        if (b >= 32 * int'(s.out_links) || covered[b]) begin
          $fatal(1, "test table invalid: field %0d bit %0d", kind, b);
        end
        covered[b] = 1'b1;
        frame[b]   = field_bit(s, kind, i);
      end
    end
    for (int b = 0; b < FRAME_W; b++) begin
      bit enabled_link = (b / 32) < int'(s.out_links);
      if (training) frame[b] = enabled_link ? s.train_word[b%32] : s.idle_word[b%32];
      else if (!covered[b]) frame[b] = s.idle_word[b%32];
    end
    if (!training && s.field_enable[CRC_FIELD]) begin
      frame[crc_start(s)+:CRC_W] = frame_crc(frame, int'(s.out_links), crc_start(s));
    end
    return frame;
  endfunction

  // Stimulus helpers

  function automatic void random_table(inout stimulus_t s);
    int small_width[6] = '{8, 12, 3, 4, 8, 9};
    int lw_max = ((32 * MAX_LINKS - 3) / 16 < 9) ? (32 * MAX_LINKS - 3) / 16 : 9;
    int lw = $urandom_range(3, lw_max);
    int n_max = (32 * MAX_LINKS / PAIR_W < 16) ? 32 * MAX_LINKS / PAIR_W : 16;
    int payload_w;
    int out;
    int capacity;
    int used;
    int cap_max;
    int cap;
    int free_bits;
    int order[$];
    int gap[$];
    int position = 0;
    int style;
    bit crc_on;
    int candidates[$];
    int crc_at;

    // Mode, with the repeater only where the frame holds its 336 bits
    case ($urandom_range(
        0, 15
    ))
      0, 1, 2: s.mode = `MT_MODE_ENCODER;
      3, 4: s.mode = `MT_MODE_BEST_CHOICE;
      5: s.mode = `MT_MODE_STC;
      6, 7: s.mode = `MT_MODE_THRESHOLD;
      8, 9: s.mode = `MT_MODE_ENCODER_B;
      10, 11: s.mode = `MT_MODE_AUTO;
      12, 13: s.mode = `MT_MODE_AUTO_B;
      default: s.mode = (32 * MAX_LINKS >= RAW_BITS) ? `MT_MODE_REPEATER : `MT_MODE_STC;
    endcase
    s.latent_width = 4'(lw);
    case ($urandom_range(
        0, 3
    ))
      0: s.bc_n = 5'd1;
      1: s.bc_n = 5'(n_max);
      default: s.bc_n = 5'($urandom_range(1, n_max));
    endcase
    // Threshold-sum needs P of 69 or more and the record pointer, the automatic modes P of 69 or
    // more for their records and the flags field
    if (s.mode == `MT_MODE_THRESHOLD) begin
      payload_w = RECORD_MIN;
      used = RECORD_MIN + small_width[5];
    end else if (auto_mode(s)) begin
      payload_w = LATENTS * lw > RECORD_MIN ? LATENTS * lw : RECORD_MIN;
      used = payload_w + small_width[3];
    end else begin
      payload_w = payload_width(s);
      used = payload_w;
    end
    // The table check requires the mode field in every mode that sends latents
    if (s.mode == `MT_MODE_ENCODER || s.mode == `MT_MODE_ENCODER_B || auto_mode(s))
      used += small_width[2];
    // The CRC field in half of the tables where its 16 bits fit
    crc_on = $urandom_range(0, 1) && used + CRC_W <= 32 * MAX_LINKS;
    if (crc_on) used += CRC_W;
    if ($urandom_range(0, 3) == 0) out = (used + 31) / 32;
    else out = $urandom_range((used + 31) / 32, MAX_LINKS);
    s.out_links = 4'(out);
    capacity = 32 * out;
    case ($urandom_range(
        0, 7
    ))
      0, 1: s.train_count = 8'd0;
      2, 3: s.train_count = 8'd1;
      4, 5, 6: s.train_count = 8'd3;
      default: s.train_count = 8'($urandom_range(2, 6));
    endcase
    s.header = 8'($urandom);
    s.idle_word = $urandom;
    s.train_word = $urandom;
    for (int kind = 0; kind < FIELDS; kind++) begin
      s.field_start[kind*START_W+:START_W] = 9'($urandom);
    end

    // Enabled fields, payload always
    s.field_enable = '0;
    s.field_enable[6] = 1'b1;
    order.push_back(6);
    if (s.mode == `MT_MODE_THRESHOLD) begin
      s.field_enable[5] = 1'b1;
      order.push_back(5);
    end
    if (s.mode == `MT_MODE_ENCODER || s.mode == `MT_MODE_ENCODER_B || auto_mode(s)) begin
      s.field_enable[2] = 1'b1;
      order.push_back(2);
    end
    if (auto_mode(s)) begin
      s.field_enable[3] = 1'b1;
      order.push_back(3);
    end
    for (int kind = 0; kind < 6; kind++) begin
      if (s.field_enable[kind]) continue;
      if ($urandom_range(0, 3) != 0 && used + small_width[kind] <= capacity) begin
        s.field_enable[kind] = 1'b1;
        used += small_width[kind];
        order.push_back(kind);
      end
    end
    if ($urandom_range(0, 1) == 0 && used + REPORT_W <= capacity) begin
      s.field_enable[REPORT_FIELD] = 1'b1;
      used += REPORT_W;
      order.push_back(REPORT_FIELD);
    end

    // Payload capacity from W to what is left
    cap_max = capacity - (used - payload_w);
    if (cap_max > 511) cap_max = 511;
    case ($urandom_range(
        0, 3
    ))
      0: cap = payload_w;
      1: cap = cap_max;
      default: cap = $urandom_range(payload_w, cap_max);
    endcase
    s.payload_cap = 9'(cap);
    free_bits = capacity - (used - payload_w) - cap;

    // Random order, free bits spread over the gaps
    for (int i = order.size() - 1; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int i = 0; i <= order.size(); i++) gap.push_back(0);
    style = $urandom_range(0, 3);
    for (int i = 0; i < free_bits; i++) begin
      case (style)
        0: gap[order.size()]++;
        1: gap[0]++;
        default: gap[$urandom_range(0, order.size())]++;
      endcase
    end
    for (int i = 0; i < order.size(); i++) begin
      position += gap[i];
      s.field_start[order[i]*START_W+:START_W] = 9'(position);
      position += field_width(s, order[i]);
    end

    // The fields leave 16 bits at the end for the CRC. It goes to a half word that no field
    // straddles, and every field from there up moves 16 bits higher.
    if (!crc_on) return;
    for (int half = 0; CRC_W * (half + 1) <= capacity; half++) begin
      bit straddled = 1'b0;
      foreach (order[i]) begin
        int first = int'(s.field_start[order[i]*START_W+:START_W]);
        if (first < CRC_W * half && CRC_W * half < first + field_width(s, order[i]))
          straddled = 1'b1;
      end
      if (!straddled) candidates.push_back(CRC_W * half);
    end
    case ($urandom_range(
        0, 3
    ))
      0: crc_at = candidates[0];
      1: crc_at = candidates[candidates.size()-1];
      default: crc_at = candidates[$urandom_range(0, candidates.size()-1)];
    endcase
    foreach (order[i]) begin
      int first = int'(s.field_start[order[i]*START_W+:START_W]);
      if (first >= crc_at) s.field_start[order[i]*START_W+:START_W] = 9'(first + CRC_W);
    end
    s.field_start[CRC_FIELD*START_W+:START_W] = 9'(crc_at);
    s.field_enable[CRC_FIELD] = 1'b1;
  endfunction

  // Buffer outputs: in threshold-sum mode the bits taken (up to P) and a pointer inside them, and
  // in the automatic modes a record of up to P bits chosen or not, as the buffer gives them; in
  // any other mode, and besides those, noise that the packer must ignore
  function automatic void random_buffer(inout stimulus_t s);
    int cap = int'(s.payload_cap);
    int take;

    s.buf_trunc = ($urandom_range(0, 3) == 0);
    s.buf_record = 1'($urandom);
    s.buf_record_cut = ($urandom_range(0, 3) == 0);
    if (auto_mode(s) && s.buf_record) begin
      if (cap > BUF_BITS)
        $fatal(1, "test table invalid: P %0d over the buffer's %0d bits", cap, BUF_BITS);
      take = s.buf_record_cut ? RECORD_MIN : $urandom_range(RECORD_MIN, cap);
      s.buf_payload = '0;
      for (int b = 0; b < take; b++) s.buf_payload[b] = 1'($urandom);
      s.buf_pointer = 9'($urandom);
      return;
    end
    if (s.mode != `MT_MODE_THRESHOLD) begin
      for (int b = 0; b < BUF_BITS; b++) s.buf_payload[b] = 1'($urandom);
      s.buf_pointer = 9'($urandom);
      return;
    end
    if (cap > BUF_BITS)
      $fatal(1, "test table invalid: P %0d over the buffer's %0d bits", cap, BUF_BITS);
    case ($urandom_range(
        0, 5
    ))
      0: take = 0;
      1, 2: take = cap;
      default: take = $urandom_range(0, cap);
    endcase
    s.buf_payload = '0;
    for (int b = 0; b < take; b++) s.buf_payload[b] = 1'($urandom);
    if (take == 0 || $urandom_range(0, 3) == 0) s.buf_pointer = POINTER_NONE;
    else s.buf_pointer = 9'($urandom_range(0, take - 1));
  endfunction

  function automatic void random_crossing(inout stimulus_t s);
    int lw = int'(s.latent_width);
    int top = (1 << lw) - 1;
    int sum;
    int style;

    s.strobe_err = ($urandom_range(0, 5) == 0);
    s.link_err   = ($urandom_range(0, 3) == 0);
    s.crossing   = 12'($urandom_range(0, CROSSINGS - 1));
    case ($urandom_range(
        0, 7
    ))
      0: sum = 0;
      1: sum = SUM_MAX;
      2: sum = $urandom_range(1, 15);
      3: sum = 1 << $urandom_range(0, 24);
      4: sum = int'($urandom_range(0, SUM_MAX) >> $urandom_range(0, 24));
      default: sum = $urandom_range(0, SUM_MAX);
    endcase
    s.module_sum = 25'(sum);
    s.zero_sum   = ($urandom_range(0, 15) == 0) ? 1'($urandom) : (sum == 0);

    for (int b = 0; b < BC_BITS; b++) s.bc[b] = 1'($urandom);
    for (int b = 0; b < STC_BITS; b++) s.stc[b] = 1'($urandom);
    for (int b = 0; b < RAW_BITS; b++) s.raw[b] = 1'($urandom);
    random_buffer(s);

    style = $urandom_range(0, 5);
    s.latent = '0;
    for (int j = 0; j < LATENTS; j++) begin
      case (style)
        0: s.latent[j*LATENT_W+:LATENT_W] = '0;
        1: s.latent[j*LATENT_W+:LATENT_W] = 9'(top);
        default: s.latent[j*LATENT_W+:LATENT_W] = 9'($urandom_range(0, top));
      endcase
    end
  endfunction

  function automatic stimulus_t reset_table();
    stimulus_t s = '0;
    s.mode = `MT_RST_MODE;
    s.latent_width = `MT_RST_LATENT_WIDTH;
    s.bc_n = `MT_RST_BC_N;
    s.out_links = `MT_RST_OUT_LINKS;
    s.train_count = `MT_RST_TRAIN_COUNT;
    s.header = `MT_RST_HEADER;
    s.idle_word = 32'hFFFF_FFFF;
    s.train_word = `MT_RST_TRAIN_WORD;
    s.field_start = {
      `MT_RST_START_REPORT,
      `MT_RST_START_CRC,
      `MT_RST_START_PAYLOAD,
      `MT_RST_START_POINTER,
      `MT_RST_START_SUM,
      `MT_RST_START_FLAGS,
      `MT_RST_START_MODE,
      `MT_RST_START_TAG,
      `MT_RST_START_HEADER
    };
    s.field_enable = `MT_RST_FIELD_ENABLE;
    s.payload_cap = `MT_RST_PAYLOAD_CAP;
    return s;
  endfunction

  // Hand-worked values guard the reference itself.
  task automatic expect_code(input int energy, input logic [7:0] code);
    if (energy_code(energy) !== code) begin
      $fatal(1, "reference code of %0d is %02h, hand value %02h", energy, energy_code(energy),
             code);
    end
  endtask

  task automatic expect_word(input frame_t frame, input int link, input logic [31:0] word,
                             input string what);
    if (frame[link*LINK_W+:LINK_W] !== word) begin
      $fatal(1, "reference word %0d of %s is %08h, hand value %08h", link, what,
             frame[link*LINK_W+:LINK_W], word);
    end
  endtask

  task automatic add_directed();
    stimulus_t s;
    frame_t frame;

    expect_code(0, 8'h00);
    expect_code(7, 8'h07);
    expect_code(8, 8'h08);
    expect_code(15, 8'h0F);
    expect_code(1000, 8'h3F);
    expect_code(SUM_MAX, 8'hB3);

    // Reset table with idle ones: tag 0x123, link error, S = 1000, latent 0 at 31
    s = reset_table();
    s.crossing = 12'h123;
    s.link_err = 1'b1;
    s.module_sum = 25'd1000;
    s.latent[4:0] = 5'd31;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF881_23A5, "reset table");
    expect_word(frame, 1, 32'h0000_00F9, "reset table");
    expect_word(frame, 2, 32'h0000_0000, "reset table");
    expect_word(frame, 3, 32'hFFF8_0000, "reset table");
    for (int link = 4; link < MAX_LINKS; link++) expect_word(frame, link, '1, "reset table");
    frame = reference(s, 1'b1);
    for (int link = 0; link < 4; link++) expect_word(frame, link, 32'hAAAA_AAAA, "training");
    for (int link = 4; link < MAX_LINKS; link++) expect_word(frame, link, '1, "training");
    pending.push_back(s);

    // The same crossing in encoder B: 5 in the mode field at bits 20 to 22, latents as in mode 0
    s.mode = `MT_MODE_ENCODER_B;
    frame  = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF8D1_23A5, "encoder B");
    expect_word(frame, 1, 32'h0000_00F9, "encoder B");
    expect_word(frame, 2, 32'h0000_0000, "encoder B");
    expect_word(frame, 3, 32'hFFF8_0000, "encoder B");
    pending.push_back(s);

    // Encoder B at nine bits: latent j = 0x101 + 16 j sits at payload bit 9 j, so word 1 holds
    // latents 0 to 2 from bit 3 and the low two bits of latent 3 in bits 30 and 31
    s.latent_width = 4'd9;
    s.out_links = 4'd6;
    s.payload_cap = 9'd144;
    for (int j = 0; j < LATENTS; j++) s.latent[j*LATENT_W+:LATENT_W] = 9'(9'h101 + 16 * j);
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF8D1_23A5, "encoder B at nine bits");
    expect_word(frame, 1, 32'h6431_1809, "encoder B at nine bits");
    pending.push_back(s);
    s = reset_table();
    s.crossing = 12'h123;
    s.link_err = 1'b1;
    s.module_sum = 25'd1000;
    s.latent[4:0] = 5'd31;

    // Best-choice with N = 3 on the same table: pairs (47, 7F), (5, 3F) and (0, 00) from bit 35,
    // and the fourth pair masked
    s.mode = `MT_MODE_BEST_CHOICE;
    s.bc_n = 5'd3;
    s.bc = '1;
    s.bc[0+:3*PAIR_W] = {7'h00, 6'd0, 7'h3F, 6'd5, 7'h7F, 6'd47};
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF8A1_23A5, "best-choice");
    expect_word(frame, 1, 32'h0FC5_FF79, "best-choice");
    expect_word(frame, 2, 32'h0000_0000, "best-choice");
    expect_word(frame, 3, 32'hFFF8_0000, "best-choice");
    pending.push_back(s);
    s.mode = `MT_MODE_ENCODER;
    s.bc = '0;

    // Threshold-sum with the pointer at 35 and P = 80 from bit 44: pointer 3, bit 0 and bits 76
    // to 79 of the payload, truncation flag
    s.mode = `MT_MODE_THRESHOLD;
    s.field_start[5*START_W+:START_W] = 9'd35;
    s.field_start[6*START_W+:START_W] = 9'd44;
    s.field_enable[5] = 1'b1;
    s.buf_trunc = 1'b1;
    s.buf_pointer = 9'd3;
    s.buf_payload = '0;
    s.buf_payload[0] = 1'b1;
    s.buf_payload[76+:4] = 4'hF;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hFA91_23A5, "threshold-sum");
    expect_word(frame, 1, 32'h0000_1019, "threshold-sum");
    expect_word(frame, 2, 32'h0000_0000, "threshold-sum");
    expect_word(frame, 3, 32'hFF00_0000, "threshold-sum");
    pending.push_back(s);

    // Nothing taken, no record start
    s.buf_trunc = 1'b0;
    s.buf_pointer = POINTER_NONE;
    s.buf_payload = '0;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF891_23A5, "empty threshold-sum");
    expect_word(frame, 1, 32'h0000_0FF9, "empty threshold-sum");
    pending.push_back(s);

    // First frame after leaving threshold-sum: flag set, pointer field 0x1FF, buffer bits ignored
    s.mode = `MT_MODE_ENCODER;
    s.buf_trunc = 1'b1;
    s.buf_pointer = 9'd5;
    s.buf_payload = '1;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hFA81_23A5, "after threshold-sum");
    expect_word(frame, 1, 32'h0000_0FF9 | (32'd31 << 12), "after threshold-sum");
    pending.push_back(s);
    s.buf_trunc = 1'b0;
    s.buf_pointer = '0;
    s.buf_payload = '0;
    s.field_start[6*START_W+:START_W] = `MT_RST_START_PAYLOAD;
    s.field_start[5*START_W+:START_W] = `MT_RST_START_POINTER;
    s.field_enable[5] = 1'b0;

    // Largest and zero sums, every flag
    s.module_sum = 25'(SUM_MAX);
    s.strobe_err = 1'b1;
    s.zero_sum = 1'b0;
    s.latent = '1;
    for (int j = 0; j < LATENTS; j++) s.latent[j*LATENT_W+5+:4] = '0;
    pending.push_back(s);
    s.module_sum = '0;
    s.zero_sum   = 1'b1;
    s.link_err   = 1'b0;
    pending.push_back(s);

    // Training runs of 3, 1 and 0 frames, and a restart
    s.train_count = 8'd3;
    s.train = 1'b1;
    pending.push_back(s);
    s.train = 1'b0;
    repeat (3) pending.push_back(s);
    s.train_count = 8'd1;
    s.train = 1'b1;
    pending.push_back(s);
    s.train = 1'b0;
    repeat (2) pending.push_back(s);
    s.train_count = 8'd0;
    s.train = 1'b1;
    pending.push_back(s);
    s.train = 1'b0;
    pending.push_back(s);
    s.train_count = 8'd3;
    s.train = 1'b1;
    pending.push_back(s);
    s.train = 1'b0;
    pending.push_back(s);
    s.train = 1'b1;
    pending.push_back(s);
    s.train = 1'b0;
    repeat (4) pending.push_back(s);

    // A commit on an output link reset that leaves threshold-sum and sets a count of 2. The run
    // takes the new count, and the first data frame carries the buffer's truncation flag in
    // encoder mode with the buffer's pointer and bits ignored.
    s = reset_table();
    s.crossing = 12'h123;
    s.module_sum = 25'd1000;
    s.latent[4:0] = 5'd31;
    s.mode = `MT_MODE_THRESHOLD;
    s.train_count = 8'd5;
    s.buf_pointer = 9'd7;
    s.buf_payload = '0;
    s.buf_payload[0+:80] = '1;
    pending.push_back(s);
    s.mode = `MT_MODE_ENCODER;
    s.train_count = 8'd2;
    s.train = 1'b1;
    pending.push_back(s);
    s.train = 1'b0;
    pending.push_back(s);
    s.buf_trunc = 1'b1;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hFA01_23A5, "first data frame after training");
    expect_word(frame, 1, 32'h0000_00F9, "first data frame after training");
    pending.push_back(s);
    s.buf_trunc = 1'b0;
    pending.push_back(s);

    // Mode 6 on the reset table: crossing 100 selects cell 9 at energy 1000 (code 0x3F), so its
    // record of 76 bits has the crossing number in payload bits 0 to 11, count 1 at 12, map bit
    // 30 and the code in bits 69 to 75. The record frame has mode field 6 at frame bit 20.
    s = reset_table();
    s.mode = `MT_MODE_AUTO;
    s.crossing = 12'd100;
    s.module_sum = 25'd1000;
    s.latent[4:0] = 5'd31;
    s.buf_record = 1'b1;
    s.buf_payload = '0;
    s.buf_payload[11:0] = 12'd100;
    s.buf_payload[12] = 1'b1;
    s.buf_payload[30] = 1'b1;
    s.buf_payload[69+:7] = 7'h3F;
    s.buf_pointer = 9'h1AB;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF860_64A5, "record frame");
    expect_word(frame, 1, 32'h0000_8321, "record frame");
    expect_word(frame, 2, 32'h0000_0002, "record frame");
    expect_word(frame, 3, 32'hFFF8_3F00, "record frame");
    pending.push_back(s);

    // Crossing 101 above the limit: latents with mode field 0, the buffer's record ignored
    s.crossing = 12'd101;
    s.buf_record = 1'b0;
    s.buf_record_cut = 1'b1;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF800_65A5, "latents frame of mode 6");
    expect_word(frame, 1, 32'h0000_00F9, "latents frame of mode 6");
    expect_word(frame, 2, 32'h0000_0000, "latents frame of mode 6");
    expect_word(frame, 3, 32'hFFF8_0000, "latents frame of mode 6");
    pending.push_back(s);

    // Mode 7: latents name topology B (5), a record frame is 6 as in mode 6
    s.mode = `MT_MODE_AUTO_B;
    s.buf_record_cut = 1'b0;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF850_65A5, "latents frame of mode 7");
    expect_word(frame, 1, 32'h0000_00F9, "latents frame of mode 7");
    pending.push_back(s);

    // A cut record of crossing 100 in mode 7 with the record pointer at 115: its header alone
    // with bit 18 set, pointer 0 and the truncation flag at frame bit 25
    s.crossing = 12'd100;
    s.buf_record = 1'b1;
    s.buf_record_cut = 1'b1;
    s.buf_payload = '0;
    s.buf_payload[11:0] = 12'd100;
    s.buf_payload[18] = 1'b1;
    s.field_start[5*START_W+:START_W] = 9'd115;
    s.field_enable[5] = 1'b1;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hFA60_64A5, "cut record frame");
    expect_word(frame, 1, 32'h0020_0321, "cut record frame");
    expect_word(frame, 2, 32'h0000_0000, "cut record frame");
    expect_word(frame, 3, 32'hF000_0000, "cut record frame");
    pending.push_back(s);

    // The same as a latents frame: pointer 0x1FF at 115, flag from the buffer's own only
    s.buf_record = 1'b0;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF850_64A5, "latents frame with a cut record");
    expect_word(frame, 3, 32'hFFF8_0000, "latents frame with a cut record");
    pending.push_back(s);
  endtask

  // Frame CRC. The hand values come from binascii.crc_hqx with initial value 0xFFFF over the
  // frame's bytes, most significant byte of the last enabled link first.
  task automatic add_directed_crc();
    stimulus_t s;
    frame_t frame;

    // At bit 0, with the other fields of the reset table 16 bits higher, LW 4 and P = 77
    s = reset_table();
    s.crossing = 12'h123;
    s.link_err = 1'b1;
    s.module_sum = 25'd1000;
    s.latent[4:0] = 5'd31;
    s.latent_width = 4'd4;
    s.payload_cap = 9'd77;
    for (int kind = 0; kind < CRC_FIELD; kind++) begin
      s.field_start[kind*START_W+:START_W] += 9'd16;
    end
    s.field_start[CRC_FIELD*START_W+:START_W] = 9'd0;
    s.field_enable[CRC_FIELD] = 1'b1;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'h23A5_2B26, "CRC at bit 0");
    expect_word(frame, 1, 32'h0079_F881, "CRC at bit 0");
    expect_word(frame, 3, 32'h0000_0000, "CRC at bit 0");
    pending.push_back(s);
    s.strobe_err = 1'b1;
    s.zero_sum   = 1'b1;
    pending.push_back(s);

    // In the high half of link 1, with the payload moved to link 2 and P = 64
    s.strobe_err = 1'b0;
    s.zero_sum = 1'b0;
    s.field_start = {
      9'd48,
      9'd64,
      `MT_RST_START_POINTER,
      `MT_RST_START_SUM,
      `MT_RST_START_FLAGS,
      `MT_RST_START_MODE,
      `MT_RST_START_TAG,
      `MT_RST_START_HEADER
    };
    s.payload_cap = 9'd64;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF881_23A5, "CRC in a high half word");
    expect_word(frame, 1, 32'h91D5_FFF9, "CRC in a high half word");
    expect_word(frame, 2, 32'h0000_000F, "CRC in a high half word");
    pending.push_back(s);

    // In the last half word of the last enabled link, with the payload back at 35 and P = 77
    s.field_start[`MT_FIELD_PAYLOAD*START_W+:START_W] = `MT_RST_START_PAYLOAD;
    s.payload_cap = 9'd77;
    s.field_start[CRC_FIELD*START_W+:START_W] = 9'd112;
    frame = reference(s, 1'b0);
    expect_word(frame, 1, 32'h0000_0079, "CRC in the last half word");
    expect_word(frame, 3, 32'h7FEE_0000, "CRC in the last half word");
    pending.push_back(s);

    // The same field disabled: idle bits in its place
    s.field_enable[CRC_FIELD] = 1'b0;
    frame = reference(s, 1'b0);
    expect_word(frame, 3, 32'hFFFF_0000, "CRC disabled");
    pending.push_back(s);

    // Training frames with the field enabled carry the training word alone
    s.field_enable[CRC_FIELD] = 1'b1;
    s.train_count = 8'd2;
    s.train = 1'b1;
    frame = reference(s, 1'b1);
    expect_word(frame, 3, 32'hAAAA_AAAA, "training with the CRC enabled");
    pending.push_back(s);
    s.train = 1'b0;
    repeat (2) pending.push_back(s);

    // Best-choice with N = 1 from bit 0 and the CRC in the last half word, at every OUT_LINKS
    s = reset_table();
    s.mode = `MT_MODE_BEST_CHOICE;
    s.bc_n = 5'd1;
    s.bc = '1;
    s.bc[0+:PAIR_W] = {7'h3F, 6'd5};
    s.payload_cap = 9'(PAIR_W);
    s.field_enable = '0;
    s.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
    s.field_enable[CRC_FIELD] = 1'b1;
    s.field_start[`MT_FIELD_PAYLOAD*START_W+:START_W] = 9'd0;
    for (int out = 1; out <= MAX_LINKS; out++) begin
      s.out_links = 4'(out);
      s.field_start[CRC_FIELD*START_W+:START_W] = 9'(32 * out - CRC_W);
      frame = reference(s, 1'b0);
      if (out == 1) begin
        expect_word(frame, 0, 32'h0DA5_EFC5, "CRC on one link");
        expect_word(frame, 1, 32'hFFFF_FFFF, "CRC on one link");
      end
      if (out == 4) begin
        expect_word(frame, 0, 32'hFFFF_EFC5, "CRC on four links");
        expect_word(frame, 3, 32'h942B_FFFF, "CRC on four links");
      end
      pending.push_back(s);
    end
  endtask

  // Upset report pulses, by cycle from the frame's own capture at position 60
  function automatic void add_pulse(inout stimulus_t s, input int offset,
                                    input logic [REPORT_W-1:0] regions);
    int index = offset + PLAN_LEAD;
    s.report_plan[index*REPORT_W+:REPORT_W] |= regions;
  endfunction

  // Upset report. Each data frame here names the regions of its window by hand, and the
  // reference's window must agree before the frame is built.
  task automatic add_directed_report();
    stimulus_t s;
    frame_t frame;

    // Reset table with the report after the payload, nothing in the first window
    s = reset_table();
    s.crossing = 12'h123;
    s.module_sum = 25'd1000;
    s.latent[4:0] = 5'd31;
    s.field_enable[REPORT_FIELD] = 1'b1;
    s.field_start[REPORT_FIELD*START_W+:START_W] = 9'd115;
    s.report_known = 1'b1;
    s.report = 4'b1001;
    frame = reference(s, 1'b0);
    expect_word(frame, 3, 32'hFFC8_0000, "report after the payload");
    pending.push_back(s);

    // Pulses one cycle before, at and after the capture: only the first is this frame's
    add_pulse(s, -1, 4'b0001);
    add_pulse(s, 0, 4'b0010);
    add_pulse(s, 1, 4'b0100);
    s.report_hand = 4'b0001;
    pending.push_back(s);

    // The other two, and a pulse for the next frame
    s.report_plan = '0;
    add_pulse(s, 6, 4'b1000);
    s.report_hand = 4'b0110;
    pending.push_back(s);

    // Disabled: the frame takes its window and shows idle bits there
    s.report_plan = '0;
    s.field_enable[REPORT_FIELD] = 1'b0;
    s.report_hand = 4'b1000;
    s.report = 4'b1000;
    frame = reference(s, 1'b0);
    expect_word(frame, 3, 32'hFFF8_0000, "report disabled");
    pending.push_back(s);

    // Enabled again with nothing left over, and two regions for the next window
    s.field_enable[REPORT_FIELD] = 1'b1;
    add_pulse(s, 3, 4'b0001);
    add_pulse(s, 9, 4'b0100);
    s.report_hand = 4'b0000;
    pending.push_back(s);

    // Both regions, and one more pulse into a training run of two frames, which adds a pulse of
    // each of its frames to the next data frame
    s.report_plan = '0;
    add_pulse(s, 4, 4'b0010);
    s.report_hand = 4'b0101;
    pending.push_back(s);
    s.report_plan = '0;
    s.report_known = 1'b0;
    s.train_count = 8'd2;
    s.train = 1'b1;
    add_pulse(s, 1, 4'b1000);
    pending.push_back(s);
    s.report_plan = '0;
    s.train = 1'b0;
    add_pulse(s, -2, 4'b0001);
    pending.push_back(s);
    s.report_plan  = '0;
    s.report_known = 1'b1;
    s.report_hand  = 4'b1011;
    pending.push_back(s);

    // Best-choice with N = 1 from bit 0 at every OUT_LINKS from 2: the report just below the CRC
    // in the last half word, then with the CRC at 16 in the last bits of the last link, then
    // right after that CRC
    s = reset_table();
    s.mode = `MT_MODE_BEST_CHOICE;
    s.bc_n = 5'd1;
    s.bc = '1;
    s.bc[0+:PAIR_W] = {7'h3F, 6'd5};
    s.payload_cap = 9'(PAIR_W);
    s.field_enable = '0;
    s.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
    s.field_enable[CRC_FIELD] = 1'b1;
    s.field_enable[REPORT_FIELD] = 1'b1;
    s.field_start[`MT_FIELD_PAYLOAD*START_W+:START_W] = 9'd0;
    s.report_known = 1'b1;
    for (int out = 2; out <= MAX_LINKS; out++) begin
      s.out_links = 4'(out);
      s.field_start[CRC_FIELD*START_W+:START_W] = 9'(32 * out - CRC_W);
      s.field_start[REPORT_FIELD*START_W+:START_W] = 9'(32 * out - CRC_W - REPORT_W);
      s.report_plan = '0;
      add_pulse(s, -1, 4'(1 << (out % REPORT_W)));
      s.report_hand = 4'(1 << (out % REPORT_W));
      pending.push_back(s);
      s.field_start[CRC_FIELD*START_W+:START_W] = 9'd16;
      s.field_start[REPORT_FIELD*START_W+:START_W] = 9'(32 * out - REPORT_W);
      s.report_plan = '0;
      add_pulse(s, -1, 4'(1 << ((out + 1) % REPORT_W)));
      s.report_hand = 4'(1 << ((out + 1) % REPORT_W));
      pending.push_back(s);
      s.field_start[REPORT_FIELD*START_W+:START_W] = 9'd32;
      s.report_plan = '0;
      add_pulse(s, -2, 4'b0011);
      add_pulse(s, -1, 4'b1100);
      s.report_hand = 4'b1111;
      pending.push_back(s);
    end

    // The frame of the specification's example with three links and the report at 64, without
    // and with an aligner upset in its window
    s = reset_table();
    s.mode = `MT_MODE_BEST_CHOICE;
    s.bc_n = 5'd1;
    s.bc = '0;
    s.bc[0+:PAIR_W] = {7'h3F, 6'd9};
    s.crossing = 12'd100;
    s.module_sum = 25'd1000;
    s.idle_word = '0;
    s.out_links = 4'd3;
    s.payload_cap = 9'd13;
    s.field_start[CRC_FIELD*START_W+:START_W] = 9'd48;
    s.field_start[REPORT_FIELD*START_W+:START_W] = 9'd64;
    s.field_enable[`MT_FIELD_POINTER] = 1'b0;
    s.field_enable[CRC_FIELD] = 1'b1;
    s.field_enable[REPORT_FIELD] = 1'b1;
    s.report_known = 1'b1;
    frame = reference(s, 1'b0);
    expect_word(frame, 0, 32'hF820_64A5, "report example");
    expect_word(frame, 1, 32'h463B_7E49, "report example");
    expect_word(frame, 2, 32'h0000_0000, "report example");
    pending.push_back(s);
    s.report = 4'b0100;
    frame = reference(s, 1'b0);
    expect_word(frame, 1, 32'hDAD4_7E49, "report example with an aligner upset");
    expect_word(frame, 2, 32'h0000_0004, "report example with an aligner upset");
    add_pulse(s, -2, 4'b0100);
    s.report_hand = 4'b0100;
    pending.push_back(s);
  endtask

  task automatic add_random(input int count);
    stimulus_t s;
    s = reset_table();
    for (int n = 0; n < count; n++) begin
      if (n == 0 || $urandom_range(0, 3) == 0) begin
        random_table(s);
        tables++;
      end
      random_crossing(s);
      s.report_plan = '0;
      s.report_known = 1'b0;
      s.train = ($urandom_range(0, 15) == 0);
      pending.push_back(s);
    end
  endtask

  // Token line, as the time base shifts it
  always @(posedge clk) begin
    if (!rst_n) line_reg <= '0;
    else line_reg <= {line_reg[LINE-1:0], start};
  end

  // Values and the pack group for each token from position 58; noise outside the window
  always @(posedge clk) begin
    if (line_reg[PACK_POS-1]) begin
      stimulus_t s;
      bit training;
      s = pending.pop_front();
      cfg_mode <= s.mode;
      cfg_latent_width <= s.latent_width;
      cfg_bc_n <= s.bc_n;
      cfg_out_links <= s.out_links;
      cfg_train_count <= s.train_count;
      cfg_header <= s.header;
      cfg_idle_word <= s.idle_word;
      cfg_train_word <= s.train_word;
      cfg_field_start <= s.field_start;
      cfg_field_enable <= s.field_enable;
      cfg_payload_cap <= s.payload_cap;
      pack_strobe_err <= s.strobe_err;
      pack_link_err <= s.link_err;
      pack_train <= s.train;
      crossing_number <= s.crossing;
      module_sum <= s.module_sum;
      zero_sum <= s.zero_sum;
      latent <= s.latent;
      bc_payload <= s.bc;
      stc_payload <= s.stc;
      raw_payload <= s.raw;
      buffered.push_back(s);
      if (s.train) train_end = tokens_sent + int'(s.train_count);
      training = tokens_sent < train_end;
      if (training) training_frames++;
      else mode_frames[s.mode]++;
      if (!training && record_frame(s)) record_frames++;
      if (!training && record_frame(s) && s.buf_record_cut) cut_record_frames++;
      taken.push_back(s);
      taken_training.push_back(training);
      expected_training.push_back(training);
      tokens_sent++;
      // The schedule starts with the cycle in which this token is at 58
      for (int k = 0; k < PLAN_CYCLES; k++) begin
        if (report_schedule.size() <= k) report_schedule.push_back('0);
        report_schedule[k] |= s.report_plan[k*REPORT_W+:REPORT_W];
      end
    end else begin
      pack_strobe_err <= 1'($urandom);
      pack_link_err <= 1'($urandom);
      pack_train <= 1'($urandom);
      if (!(|line_reg[PACK_POS+SLOT-2:PACK_POS])) begin
        crossing_number <= 12'($urandom);
        module_sum <= 25'($urandom);
        zero_sum <= 1'($urandom);
        for (int j = 0; j < LATENTS; j++) latent[j*LATENT_W+:LATENT_W] <= 9'($urandom);
        for (int b = 0; b < BC_BITS; b++) bc_payload[b] <= 1'($urandom);
        for (int b = 0; b < STC_BITS; b++) stc_payload[b] <= 1'($urandom);
        for (int b = 0; b < RAW_BITS; b++) raw_payload[b] <= 1'($urandom);
      end
    end
    send_report();
  end

  // Upset report pulses of the schedule, and noise in the random frames
  task automatic send_report();
    logic [REPORT_W-1:0] regions = '0;
    if (report_schedule.size() != 0) regions = report_schedule.pop_front();
    if (report_noise && $urandom_range(0, 9) == 0) regions |= REPORT_W'($urandom);
    upset_report <= regions;
  endtask

  // Frame values at the capture in position 60, the report from its window: every cycle from the
  // previous data frame's capture, or from the first cycle after reset, up to this capture
  int log_first = 0;

  always @(negedge clk) begin
    cycle_now++;
    if (!rst_n) window_first = cycle_now + 1;
    else if (line_reg[BUF_POS]) take_frame();
    report_log[cycle_now] = upset_report;
  end

  task automatic take_frame();
    stimulus_t s;
    bit training;
    logic [REPORT_W-1:0] window = '0;
    int first;
    int out;
    if (taken.size() == 0) $fatal(1, "token at 60 with no frame values");
    s = taken.pop_front();
    training = taken_training.pop_front();
    for (int c = window_first; c < cycle_now; c++) begin
      if (report_log.exists(c)) window |= report_log[c];
    end
    s.report = '0;
    if (training) begin
      if (window != '0) report_after_training = 1'b1;
    end else begin
      s.report = window;
      window_first = cycle_now;
      for (int c = log_first; c < cycle_now; c++) report_log.delete(c);
      log_first = cycle_now;
      if (s.report_known && window !== s.report_hand) begin
        $fatal(1, "reference report %b of token %0d, hand value %b", window, frames_taken,
               s.report_hand);
      end
      first = int'(s.field_start[REPORT_FIELD*START_W+:START_W]);
      out   = int'(s.out_links);
      if (s.field_enable[REPORT_FIELD]) begin
        report_frames++;
        for (int b = 0; b < REPORT_W; b++) if (window[b]) report_bits_seen[b]++;
        if (first == LINK_W * out - REPORT_W) report_frames_last++;
        if (s.field_enable[CRC_FIELD] && (first + REPORT_W == crc_start(
                s
            ) || first == crc_start(
                s
            ) + CRC_W))
          report_frames_by_crc++;
        if (report_after_training && window != '0) report_frames_carried++;
      end else if (window != '0) begin
        report_frames_hidden++;
      end
      report_after_training = 1'b0;
      if (noise_armed) begin
        report_noise = 1'b1;
        noise_armed  = 1'b0;
      end
    end
    frames_taken++;
    expected.push_back(reference(s, training));
    expected_stimulus.push_back(s);
    expected_events.push_back(frame_events(s, training));
    expected_checked.push_back(!training && s.field_enable[CRC_FIELD]);
  endtask

  // Buffer outputs from position 60; noise outside their window
  always @(posedge clk) begin
    if (line_reg[BUF_POS-1]) begin
      stimulus_t s;
      if (buffered.size() == 0) $fatal(1, "token at 59 with no buffer outputs");
      s = buffered.pop_front();
      buf_payload    <= s.buf_payload;
      buf_pointer    <= s.buf_pointer;
      buf_trunc      <= s.buf_trunc;
      buf_record     <= s.buf_record;
      buf_record_cut <= s.buf_record_cut;
    end else if (!(|line_reg[BUF_POS+SLOT-2:BUF_POS])) begin
      for (int b = 0; b < BUF_BITS; b++) buf_payload[b] <= 1'($urandom);
      buf_pointer    <= 9'($urandom);
      buf_trunc      <= 1'($urandom);
      buf_record     <= 1'($urandom);
      buf_record_cut <= 1'($urandom);
    end
  end

  // Every cycle: the strobe at 64 and the frame held until the next one
  always @(negedge clk) begin
    if (!rst_n) begin
      framed = 1'b0;
    end else begin
      frame_t want;
      if (line_reg[PACK_POS]) begin
        bit want_training;
        if (expected_training.size() == 0) $fatal(1, "token at 58 with no expected frame");
        want_training = expected_training.pop_front();
        if (frame_training !== want_training) begin
          errors++;
          $error("frame_training %b at position 58, expected %b", frame_training, want_training);
        end
      end else if (frame_training !== 1'b0) begin
        errors++;
        $error("frame_training high without a token at position 58");
      end
      if (m_link_strobe !== line_reg[L]) begin
        errors++;
        $error("m_link_strobe %b with the token at 64 %b", m_link_strobe, line_reg[L]);
      end
      if (line_reg[L]) begin
        if (expected.size() == 0) $fatal(1, "frame strobe with no expected frame");
        current = expected.pop_front();
        current_stimulus = expected_stimulus.pop_front();
        current_events = expected_events.pop_front();
        current_checked = expected_checked.pop_front();
        framed = 1'b1;
        frames_checked++;
        if (current_checked) begin
          int first;
          int out;
          first = crc_start(current_stimulus);
          out   = int'(current_stimulus.out_links);
          crc_frames++;
          crc_links[out]++;
          if (first == 0) crc_frames_at_zero++;
          if (first % LINK_W == CRC_W) crc_frames_high++;
          if (first == LINK_W * out - CRC_W) crc_frames_last++;
        end
      end
      want = framed ? current : '0;
      if (m_link_data !== want) begin
        errors++;
        if (errors <= 10) begin
          for (int link = 0; link < MAX_LINKS; link++) begin
            if (m_link_data[link*LINK_W+:LINK_W] !== want[link*LINK_W+:LINK_W]) begin
              $error("frame %0d link %0d: got %08h, expected %08h", frames_checked, link,
                     m_link_data[link*LINK_W+:LINK_W], want[link*LINK_W+:LINK_W]);
            end
          end
        end
      end
      if (framed && frame_crossing !== current_stimulus.crossing) begin
        errors++;
        $error("frame %0d: frame_crossing %0d, expected %0d", frames_checked, frame_crossing,
               current_stimulus.crossing);
      end
      if (upset !== 1'b0) begin
        errors++;
        $error("upset raised without an injected flip");
      end
      check_events();
      flip_output();
      cycles_checked++;
    end
  end

  // The frame's flags and the self-check's verdict four cycles after the strobe, nothing else
  task automatic check_events();
    logic [EVENTS-1:0] want_events;
    want_events = line_reg[L+EVENT_DELAY] ? current_events : '0;
    if (frame_event !== want_events) begin
      errors++;
      $error("frame %0d: frame_event %b, expected %b", frames_checked, frame_event, want_events);
    end
    for (int event_bit = 0; event_bit < EVENTS; event_bit++) begin
      if (frame_event[event_bit] === 1'b1) events_seen[event_bit]++;
    end
  endtask

  // Flips of the output register in the random frames, held over one rising edge. A flip up to
  // cycle S + 2 is counted when the frame is checked and its CRC no longer holds. Verilator
  // turns every assertion off at $assertoff, whatever the scope, so the hold check is off for
  // that one edge only.
  task automatic flip_output();
    int flip_bit;
    if (flip_held) begin
      release dut.link_data_reg;
      $asserton(0, dut.u_packer_checker.a_data_hold);
      flip_held = 1'b0;
    end
    if (line_reg[L]) begin
      flip_age = 0;
      if (flips_on && $urandom_range(0, 4) == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: flip_age = 1;
          1: flip_age = CHECK_AGE;
          2: flip_age = CHECK_AGE + 1;
          default: flip_age = SLOT - 4;
        endcase
      end
    end
    if (flip_age == 0 || !line_reg[L+flip_age]) return;
    if ($urandom_range(0, 3) == 0) flip_bit = $urandom_range(0, FRAME_W - 1);
    else flip_bit = $urandom_range(0, LINK_W * int'(current_stimulus.out_links) - 1);
    flipped = current;
    flipped[flip_bit] = !flipped[flip_bit];
    $assertoff(0, dut.u_packer_checker.a_data_hold);
    force dut.link_data_reg = flipped;
    flip_held = 1'b1;
    current   = flipped;
    if (flip_age <= CHECK_AGE) begin
      current_events[MISMATCH] = current_checked && crc_wrong(current, current_stimulus);
    end
    if (current_events[MISMATCH]) flips_counted++;
    else flips_uncounted++;
    flip_age = 0;
  endtask

  task automatic send_tokens(input int count);
    int gap;
    for (int n = 0; n < count; n++) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      gap = ($urandom_range(0, 3) == 0) ? $urandom_range(SLOT + 1, MAX_GAP) : SLOT;
      repeat (gap - 1) @(posedge clk);
    end
  endtask

  // Reset with the line empty: the output clears and a training run is dropped. Of three report
  // pulses, before, during and in the first cycle after the reset, only the last reaches a frame.
  task automatic add_report_pulse(input logic [REPORT_W-1:0] regions);
    @(negedge clk);
    if (report_schedule.size() == 0) report_schedule.push_back('0);
    report_schedule[0] |= regions;
  endtask

  task automatic reset_between();
    wait (line_reg == '0);
    @(posedge clk);
    if (!framed) $fatal(1, "no frame before the reset");
    add_report_pulse(4'b1000);
    repeat (2) @(posedge clk);
    rst_n <= 1'b0;
    add_report_pulse(4'b0010);
    repeat (2) @(posedge clk);
    add_report_pulse(4'b0101);
    @(posedge clk);
    train_end = tokens_sent;
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (m_link_data !== '0) $fatal(1, "m_link_data not cleared by reset");
    noise_armed = 1'b1;
  endtask

  initial begin
    int directed;
    mode_frames = '{default: 0};
    report_bits_seen = '{default: 0};
    void'($urandom(SEED));
    add_directed();
    add_directed_crc();
    add_directed_report();
    directed = pending.size();

    // Second half of a training run that a reset cuts short. Its first data frame after the
    // reset reports the pulse of the first cycle after reset, in the last bits of link 3.
    begin
      stimulus_t s;
      s = reset_table();
      s.train_count = 8'd3;
      s.train = 1'b1;
      pending.push_back(s);
      s.train = 1'b0;
      s.field_enable[REPORT_FIELD] = 1'b1;
      s.field_start[REPORT_FIELD*START_W+:START_W] = 9'd124;
      s.report_known = 1'b1;
      s.report_hand = 4'b0101;
      pending.push_back(s);
      s.report_known = 1'b0;
      repeat (2) pending.push_back(s);
    end
    add_random(RANDOM_TOKENS);
    tokens_total = pending.size();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    send_tokens(directed + 1);
    reset_between();
    flips_on = 1'b1;
    send_tokens(tokens_total - directed - 1);
    repeat (LINE + 2) @(posedge clk);

    if (frames_checked != tokens_total || expected.size() != 0 || pending.size() != 0) begin
      $fatal(1, "checked %0d of %0d frames", frames_checked, tokens_total);
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatching cycles", errors);
    end
    $display("MAX_LINKS %0d: %0d frames in %0d cycles, %0d tables, %0d training frames", MAX_LINKS,
             frames_checked, cycles_checked, tables, training_frames);
    $display(
        "data frames by mode: encoder %0d, threshold-sum %0d, best-choice %0d, super-trigger-cell %0d, repeater %0d, encoder B %0d",
        mode_frames[`MT_MODE_ENCODER], mode_frames[`MT_MODE_THRESHOLD],
        mode_frames[`MT_MODE_BEST_CHOICE], mode_frames[`MT_MODE_STC],
        mode_frames[`MT_MODE_REPEATER], mode_frames[`MT_MODE_ENCODER_B]);
    $display("  automatic %0d, automatic B %0d, of them %0d record frames, %0d with a cut record",
             mode_frames[`MT_MODE_AUTO], mode_frames[`MT_MODE_AUTO_B], record_frames,
             cut_record_frames);
    $display(
        "CRC in %0d data frames over %0d link counts, %0d at bit 0, %0d in a high half word, %0d in the last half word",
        crc_frames, crc_links.num(), crc_frames_at_zero, crc_frames_high, crc_frames_last);
    $display("output register flips: %0d counted, %0d not; frame events %p", flips_counted,
             flips_uncounted, events_seen);
    if (crc_links.num() != MAX_LINKS || crc_frames_at_zero == 0 || crc_frames_high == 0 ||
        crc_frames_last == 0)
      $fatal(1, "the CRC was not checked at every link count and place");
    if (flips_counted < 5 || flips_uncounted < 5)
      $fatal(1, "too few counted or uncounted flips of the output register");
    foreach (events_seen[event_bit]) begin
      if (events_seen[event_bit] == 0) $fatal(1, "frame_event bit %0d never pulsed", event_bit);
    end
    $display(
        "upset report in %0d data frames, bits %p, %0d in the last bits, %0d beside the CRC, %0d after training, %0d taken disabled",
        report_frames, report_bits_seen, report_frames_last, report_frames_by_crc,
        report_frames_carried, report_frames_hidden);
    if (report_frames < 50 || report_frames_last == 0 || report_frames_by_crc == 0 ||
        report_frames_carried == 0 || report_frames_hidden == 0)
      $fatal(1, "the upset report was not checked in every case");
    foreach (report_bits_seen[b]) begin
      if (report_bits_seen[b] == 0) $fatal(1, "report bit %0d never set in a frame", b);
    end
    if (mode_frames[`MT_MODE_THRESHOLD] == 0) $fatal(1, "no threshold-sum data frame was checked");
    if (mode_frames[`MT_MODE_ENCODER_B] == 0) $fatal(1, "no encoder B data frame was checked");
    if (mode_frames[`MT_MODE_AUTO] == 0 || mode_frames[`MT_MODE_AUTO_B] == 0 ||
        record_frames < 20 || cut_record_frames == 0)
      $fatal(1, "too few frames of the automatic modes were checked");
    $display("PASS tb_mt_packer");
    $finish;
  end

endmodule
