// Shared classes of the mt_conc top-level testbench
`timescale 1ns / 1ps
`include "mt_defs.vh"

package mt_tb_pkg;

  localparam int FRAME_BITS = 14 * `MT_LINK_W;
  localparam bit [`MT_FIELDS-1:0] FIELD_TAG = 1 << `MT_FIELD_TAG;
  localparam bit [`MT_FIELDS-1:0] FIELD_FLAGS = 1 << `MT_FIELD_FLAGS;
  localparam bit [`MT_FIELDS-1:0] FIELD_SUM = 1 << `MT_FIELD_SUM;
  localparam bit [`MT_FIELDS-1:0] FIELD_MODE = 1 << `MT_FIELD_MODE;
  localparam bit [`MT_FIELDS-1:0] FIELD_CRC = 1 << `MT_FIELD_CRC;
  localparam bit [`MT_FIELDS-1:0] FIELD_REPORT = 1 << `MT_FIELD_REPORT;
  localparam int REPORT_BITS = 4;

  // Frame CRC of the interface specification, kept apart from the shared defines
  localparam int CRC_BITS = 16;
  localparam bit [CRC_BITS-1:0] CRC_POLY = 16'h1021;
  localparam bit [CRC_BITS-1:0] CRC_START = 16'hFFFF;
  localparam int CRC_ALIGN = 16;

  // Modes that the random mode walks commit, bit m for mode m
  localparam bit [7:0] MODES_COMMITTED = 8'b1111_1111;
  localparam int REPEATER_MIN_LINKS = 11;
  localparam int BUF_DEPTH_MAX = 16;

  function automatic bit is_encoder(int mode);
    return mode == `MT_MODE_ENCODER || mode == `MT_MODE_ENCODER_B;
  endfunction

  // Modes 6 and 7 choose the crossing's own record or the latents
  function automatic bit is_automatic(int mode);
    return mode == `MT_MODE_AUTO || mode == `MT_MODE_AUTO_B;
  endfunction

  // Modes whose frames may carry latents, which need the mode field
  function automatic bit sends_latents(int mode);
    return is_encoder(mode) || is_automatic(mode);
  endfunction

  function automatic bit is_topology_b(int mode);
    return mode == `MT_MODE_ENCODER_B || mode == `MT_MODE_AUTO_B;
  endfunction

  // Mode field codes that a frame may carry under MODE: the record or the
  // latents of its topology in modes 6 and 7, MODE itself in the others
  function automatic bit mode_field_allowed(int mode, int code);
    case (mode)
      `MT_MODE_AUTO:   return code == `MT_FRAME_MODE_RECORD || code == `MT_MODE_ENCODER;
      `MT_MODE_AUTO_B: return code == `MT_FRAME_MODE_RECORD || code == `MT_MODE_ENCODER_B;
      default:         return code == mode;
    endcase
  endfunction

  // Longest record that the choice may send under a limit of cells
  function automatic int record_width(int cells);
    return `MT_REC_EMPTY_W + `MT_ECODE_W * cells;
  endfunction

  // Bitwise CRC of the enabled links, link links - 1 first and each word from
  // bit 31 down, with the 16 bits of the field at start read as 0
  function automatic bit [CRC_BITS-1:0] frame_crc(bit [FRAME_BITS-1:0] frame, int links, int start);
    bit [CRC_BITS-1:0] crc;
    bit                feedback;
    crc = CRC_START;
    for (int b = `MT_LINK_W * links - 1; b >= 0; b--) begin
      feedback = crc[CRC_BITS-1] ^ ((b >= start && b < start + CRC_BITS) ? 1'b0 : frame[b]);
      crc = {crc[CRC_BITS-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  // The field's bits as the frame carries them
  function automatic bit [CRC_BITS-1:0] crc_field(bit [FRAME_BITS-1:0] frame, int start);
    return frame[start+:CRC_BITS];
  endfunction

  // The worked frame and the two start values that the specification gives.
  // Returns an empty string when frame_crc agrees with all three.
  function automatic string crc_self_test();
    bit [FRAME_BITS-1:0] frame;
    frame = '0;
    frame[31:0] = 32'hF820_64A5;
    frame[63:32] = 32'h0000_7E49;
    if (frame_crc(frame, 2, 48) != 16'hF3FC)
      return $sformatf("worked frame gives %04h, not F3FC", frame_crc(frame, 2, 48));
    frame[63:48] = 16'hF3FC;
    if (frame_crc(frame, 2, 48) != 16'hF3FC) return "worked frame depends on its own CRC bits";
    frame = '0;
    if (frame_crc(frame, 1, 0) != 16'h84C0) return $sformatf("one zero link gives %04h, not 84C0", frame_crc(frame, 1, 0));
    if (frame_crc(frame, 13, 0) != 16'h4685)
      return $sformatf("13 zero links give %04h, not 4685", frame_crc(frame, 13, 0));
    return "";
  endfunction

  // Every stimulus stream draws from a generator of its own, seeded from the
  // test seed. The draws then never depend on the order in which the
  // simulator runs processes, and both passes drive the same stimulus.
  class tb_rng;
    local bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      bit [63:0] z;
      z = {seed, stream} + 64'h9E37_79B9_7F4A_7C15;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      state = z ^ (z >> 31);
      if (state == 64'd0) state = 64'd1;
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      bit [31:0] span;
      span = 32'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // Register image of one configuration
  class mt_tb_config;
    int        mode;
    int        latent_width;
    int        bc_n;
    int        out_links;
    bit [11:0] link_enable;
    int        lock_n;
    int        loss_n;
    int        tag_offset;
    int        train_count;
    bit [7:0]  header;
    bit [31:0] idle_word;
    bit [31:0] train_word;
    int        field_start  [`MT_FIELDS];
    bit        field_enable [`MT_FIELDS];
    int        payload_cap;
    int        auto_max_cells;
    int        gain         [`MT_CELLS];
    int        threshold    [`MT_CELLS];
    bit [1:0]  conv_weight  [`MT_CONV_WEIGHTS];
    int        conv_shift   [`MT_FILTERS];
    bit [1:0]  dense_weight [`MT_DENSE_WEIGHTS];
    int        dense_scale  [`MT_LATENTS];
    int        dense_shift  [`MT_LATENTS];

    function new();
      set_reset();
    endfunction

    function void set_reset();
      mode         = `MT_RST_MODE;
      latent_width = `MT_RST_LATENT_WIDTH;
      bc_n         = `MT_RST_BC_N;
      out_links    = `MT_RST_OUT_LINKS;
      link_enable  = `MT_RST_LINK_ENABLE;
      lock_n       = `MT_RST_LOCK_N;
      loss_n       = `MT_RST_LOSS_N;
      tag_offset   = `MT_RST_TAG_OFFSET;
      train_count  = `MT_RST_TRAIN_COUNT;
      header       = `MT_RST_HEADER;
      idle_word    = `MT_RST_IDLE_WORD;
      train_word   = `MT_RST_TRAIN_WORD;
      payload_cap  = `MT_RST_PAYLOAD_CAP;
      auto_max_cells = `MT_RST_AUTO_MAX_CELLS;
      field_start[`MT_FIELD_HEADER]  = `MT_RST_START_HEADER;
      field_start[`MT_FIELD_TAG]     = `MT_RST_START_TAG;
      field_start[`MT_FIELD_MODE]    = `MT_RST_START_MODE;
      field_start[`MT_FIELD_FLAGS]   = `MT_RST_START_FLAGS;
      field_start[`MT_FIELD_SUM]     = `MT_RST_START_SUM;
      field_start[`MT_FIELD_POINTER] = `MT_RST_START_POINTER;
      field_start[`MT_FIELD_PAYLOAD] = `MT_RST_START_PAYLOAD;
      field_start[`MT_FIELD_CRC]     = `MT_RST_START_CRC;
      field_start[`MT_FIELD_REPORT]  = `MT_RST_START_REPORT;
      for (int k = 0; k < `MT_FIELDS; k++) field_enable[k] = `MT_RST_FIELD_ENABLE >> k;
      foreach (gain[i]) gain[i] = `MT_RST_GAIN;
      foreach (threshold[i]) threshold[i] = `MT_RST_THRESH;
      foreach (conv_weight[i]) conv_weight[i] = `MT_W_ZERO;
      foreach (conv_shift[i]) conv_shift[i] = `MT_RST_CONV_SHIFT;
      foreach (dense_weight[i]) dense_weight[i] = `MT_W_ZERO;
      foreach (dense_scale[i]) dense_scale[i] = `MT_RST_DENSE_SCALE;
      foreach (dense_shift[i]) dense_shift[i] = `MT_RST_DENSE_SHIFT;
    endfunction

    function void copy_from(mt_tb_config other);
      mode         = other.mode;
      latent_width = other.latent_width;
      bc_n         = other.bc_n;
      out_links    = other.out_links;
      link_enable  = other.link_enable;
      lock_n       = other.lock_n;
      loss_n       = other.loss_n;
      tag_offset   = other.tag_offset;
      train_count  = other.train_count;
      header       = other.header;
      idle_word    = other.idle_word;
      train_word   = other.train_word;
      payload_cap  = other.payload_cap;
      auto_max_cells = other.auto_max_cells;
      field_start  = other.field_start;
      field_enable = other.field_enable;
      gain         = other.gain;
      threshold    = other.threshold;
      conv_weight  = other.conv_weight;
      conv_shift   = other.conv_shift;
      dense_weight = other.dense_weight;
      dense_scale  = other.dense_scale;
      dense_shift  = other.dense_shift;
    endfunction

    function int field_width(int kind);
      case (kind)
        `MT_FIELD_HEADER:  return `MT_HEADER_W;
        `MT_FIELD_TAG:     return `MT_CNUM_W;
        `MT_FIELD_MODE:    return `MT_MODE_W;
        `MT_FIELD_FLAGS:   return `MT_FLAGS_W;
        `MT_FIELD_SUM:     return `MT_SCODE_W;
        `MT_FIELD_POINTER: return `MT_POINTER_W;
        `MT_FIELD_CRC:     return CRC_BITS;
        `MT_FIELD_REPORT:  return REPORT_BITS;
        default:           return payload_cap;
      endcase
    endfunction

    function int field_end(int kind);
      return field_start[kind] + field_width(kind);
    endfunction

    // CHECK_STATUS that the table check gives for this shadow in a build of
    // max_links links
    function bit [7:0] check_status(int max_links);
      bit [7:0] status;
      status = 8'h00;
      if (!(latent_width inside {[`MT_LW_MIN : `MT_LW_MAX]}) || !(bc_n inside {[`MT_BC_N_MIN : `MT_BC_N_MAX]}) ||
          !(out_links inside {[1 : max_links]}) || !(lock_n inside {[1 : 7]}) || !(loss_n inside {[2 : 7]}) ||
          (is_automatic(mode) && auto_max_cells > `MT_CELLS))
        status[`MT_CHECK_SETTING] = 1'b1;
      for (int a = 0; a < `MT_FIELDS; a++) begin
        if (!field_enable[a]) continue;
        if (field_end(a) > `MT_LINK_W * out_links) status[`MT_CHECK_OUTSIDE] = 1'b1;
        for (int b = a + 1; b < `MT_FIELDS; b++)
          if (field_enable[b] && field_start[a] < field_end(b) && field_start[b] < field_end(a))
            status[`MT_CHECK_OVERLAP] = 1'b1;
      end
      if (!field_enable[`MT_FIELD_PAYLOAD] || (mode != `MT_MODE_THRESHOLD && payload_width(mode) > payload_cap) ||
          (mode == `MT_MODE_THRESHOLD && (!field_enable[`MT_FIELD_POINTER] || payload_cap < `MT_REC_EMPTY_W)) ||
          (sends_latents(mode) && !field_enable[`MT_FIELD_MODE]) ||
          (is_automatic(mode) && (!field_enable[`MT_FIELD_FLAGS] || record_width(auto_max_cells) > payload_cap)))
        status[`MT_CHECK_PAYLOAD] = 1'b1;
      if (field_enable[`MT_FIELD_CRC] && field_start[`MT_FIELD_CRC] % CRC_ALIGN != 0) status[`MT_CHECK_CRC_START] = 1'b1;
      return status;
    endfunction

    // Encoder weights, gains, shifts and scales
    function void draw_datapath(tb_rng rng);
      foreach (gain[i]) gain[i] = rng.chance(75) ? rng.range(700, 1400) : rng.range(0, 2047);
      foreach (conv_weight[i]) conv_weight[i] = rng.next() & 3;
      foreach (conv_shift[i]) conv_shift[i] = rng.range(0, 4);
      foreach (dense_weight[i]) dense_weight[i] = rng.next() & 3;
      foreach (dense_scale[i]) dense_scale[i] = rng.chance(90) ? rng.range(1, 15) : 0;
      foreach (dense_shift[i]) dense_shift[i] = rng.range(2, 11);
    endfunction

    // Topology B reads the weight bytes as nibbles, so its weight w is the
    // pair of ternary codes 2w (low bits) and 2w + 1
    function int weight_b(bit dense, int index);
      bit signed [`MT_NIBBLE_W-1:0] nibble;
      nibble = dense ? {dense_weight[2*index+1], dense_weight[2*index]} :
                       {conv_weight[2*index+1], conv_weight[2*index]};
      return int'(nibble);
    endfunction

    function void set_weight_b(bit dense, int index, int value);
      bit [`MT_NIBBLE_W-1:0] nibble;
      nibble = `MT_NIBBLE_W'(value);
      if (dense) {dense_weight[2*index+1], dense_weight[2*index]} = nibble;
      else {conv_weight[2*index+1], conv_weight[2*index]} = nibble;
    endfunction

    // 4-bit weights from low to high, and shifts for B's four filters
    function void draw_weights_b(tb_rng rng, int low = -8, int high = 7);
      for (int w = 0; w < `MT_CONV_WEIGHTS_B; w++) set_weight_b(1'b0, w, rng.range(low, high));
      for (int w = 0; w < `MT_DENSE_WEIGHTS_B; w++) set_weight_b(1'b1, w, rng.range(low, high));
      for (int f = 0; f < `MT_FILTERS_B; f++) conv_shift[f] = rng.range(1, 6);
    endfunction

    // Encoder weights, shifts and scales back at their reset values
    function void clear_encoder();
      foreach (conv_weight[i]) conv_weight[i] = `MT_W_ZERO;
      foreach (conv_shift[i]) conv_shift[i] = `MT_RST_CONV_SHIFT;
      foreach (dense_weight[i]) dense_weight[i] = `MT_W_ZERO;
      foreach (dense_scale[i]) dense_scale[i] = `MT_RST_DENSE_SCALE;
      foreach (dense_shift[i]) dense_shift[i] = `MT_RST_DENSE_SHIFT;
    endfunction

    // A valid encoder table in either topology: random order, random gaps,
    // random unused starts
    function void draw_table(tb_rng rng, int max_links, bit [`MT_FIELDS-1:0] keep,
                             int encoder_mode = `MT_MODE_ENCODER);
      int total;
      int lw;

      mode = encoder_mode;
      for (int k = 0; k < `MT_FIELD_POINTER; k++)
        field_enable[k] = keep[k] || rng.chance(85);
      field_enable[`MT_FIELD_POINTER] = 1'b0;
      field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      // The table check requires the mode field in both encoder modes
      field_enable[`MT_FIELD_MODE] = 1'b1;
      field_enable[`MT_FIELD_CRC] = keep[`MT_FIELD_CRC] || rng.chance(50);
      field_enable[`MT_FIELD_REPORT] = keep[`MT_FIELD_REPORT] || rng.chance(50);

      // narrower latents first, then the CRC and report fields unless kept
      lw = rng.range(`MT_LW_MIN, `MT_LW_MAX);
      forever begin
        payload_cap = `MT_LATENTS * lw + (rng.chance(50) ? 0 : rng.range(1, 24));
        total = 0;
        for (int k = 0; k < `MT_FIELDS; k++) if (field_enable[k]) total += field_width(k);
        if (total <= 32 * max_links) break;
        if (lw == `MT_LW_MIN) begin
          if (!keep[`MT_FIELD_CRC] && field_enable[`MT_FIELD_CRC]) begin
            field_enable[`MT_FIELD_CRC] = 1'b0;
            total -= CRC_BITS;
          end
          if (total > 32 * max_links && !keep[`MT_FIELD_REPORT] && field_enable[`MT_FIELD_REPORT]) begin
            field_enable[`MT_FIELD_REPORT] = 1'b0;
            total -= REPORT_BITS;
          end
          break;
        end
        lw--;
      end
      latent_width = lw;

      place_fields(rng, max_links, total);
    endfunction

    // Links just enough for the enabled fields (or one more), the fields in a
    // random order with random gaps, and random starts for the disabled ones
    function void place_fields(tb_rng rng, int max_links, int total);
      int order [$];
      int min_links;

      min_links = (total + 31) / 32;
      out_links = rng.range(min_links, (min_links < max_links) ? min_links + 1 : max_links);

      for (int k = 0; k < `MT_FIELDS; k++) begin
        if (field_enable[k]) order.push_back(k);
        else field_start[k] = rng.range(0, 511);
      end
      for (int i = order.size() - 1; i > 0; i--) begin
        int j;
        int held;
        j = rng.range(0, i);
        held = order[i];
        order[i] = order[j];
        order[j] = held;
      end
      if (!lay_out(rng, order, out_links, 40, 12, 1'b0, 1'b0))
        $fatal(1, "%0d bits of fields do not fit %0d links", total, out_links);
    endfunction

    // Starts of the enabled fields in the order given over links links. Each
    // gap before a field is drawn with gap_percent chance, up to gap_most bits
    // (no limit when negative). With pin_first the first field starts at bit 0,
    // with pin_last the last one ends on the last bit. An enabled CRC field
    // is moved in the order where its half word cannot be reached, and lands
    // on a half word drawn from those the other fields leave free. Returns 0
    // when the fields do not fit.
    function bit lay_out(tb_rng rng, ref int order [$], input int links, input int gap_percent,
                         input int gap_most, input bit pin_first, input bit pin_last);
      int total;
      int slack;
      int crc_index;
      int prefix;
      int crc_at;
      int budget;
      int position;
      int gap;
      int tries [$];

      total = 0;
      crc_index = -1;
      foreach (order[i]) begin
        total += field_width(order[i]);
        if (order[i] == `MT_FIELD_CRC) crc_index = i;
      end
      slack = `MT_LINK_W * links - total;
      if (slack < 0) return 1'b0;

      // a half word within reach of the CRC field
      crc_at = -1;
      if (crc_index >= 0) begin
        prefix = 0;
        for (int i = 0; i < crc_index; i++) prefix += field_width(order[i]);
        if (crc_gap(prefix) > slack) begin
          for (int i = (pin_first ? 1 : 0); i < order.size() - (pin_last ? 1 : 0); i++)
            if (i != crc_index) tries.insert(rng.range(0, tries.size()), i);
          foreach (tries[t]) begin
            order.delete(crc_index);
            order.insert(tries[t], `MT_FIELD_CRC);
            crc_index = tries[t];
            prefix = 0;
            for (int i = 0; i < crc_index; i++) prefix += field_width(order[i]);
            if (crc_gap(prefix) <= slack) break;
          end
          if (crc_gap(prefix) > slack) return 1'b0;
        end
        if (pin_first && crc_index == 0) crc_at = 0;
        else if (pin_last && crc_index == order.size() - 1) crc_at = prefix + slack;
        else crc_at = CRC_ALIGN * rng.range((prefix + crc_gap(prefix)) / CRC_ALIGN, (prefix + slack) / CRC_ALIGN);
      end

      position = 0;
      budget = (crc_index >= 0) ? crc_at - prefix : slack;
      foreach (order[i]) begin
        if (i == crc_index + 1 && crc_index >= 0) budget = slack - (crc_at - prefix);
        gap = (budget > 0 && rng.chance(gap_percent)) ? rng.range(0, (gap_most >= 0 && budget > gap_most) ? gap_most : budget) : 0;
        if (i == 0 && pin_first) gap = 0;
        if (i == crc_index || (i == order.size() - 1 && pin_last)) gap = budget;
        position += gap;
        budget -= gap;
        field_start[order[i]] = position;
        position += field_width(order[i]);
      end
      return 1'b1;
    endfunction

    // Bits from position to the next half word
    static function int crc_gap(int position);
      return (CRC_ALIGN - position % CRC_ALIGN) % CRC_ALIGN;
    endfunction

    function int payload_width(int for_mode);
      case (for_mode)
        `MT_MODE_ENCODER:     return `MT_LATENTS * latent_width;
        `MT_MODE_ENCODER_B:   return `MT_LATENTS * latent_width;
        `MT_MODE_BEST_CHOICE: return `MT_BC_PAIR_W * bc_n;
        `MT_MODE_STC:         return `MT_STC_PAYLOAD_W;
        `MT_MODE_REPEATER:    return `MT_RAW_PAYLOAD_W;
        `MT_MODE_AUTO, `MT_MODE_AUTO_B: begin
          if (record_width(auto_max_cells) > `MT_LATENTS * latent_width) return record_width(auto_max_cells);
          return `MT_LATENTS * latent_width;
        end
        default:              return payload_cap;
      endcase
    endfunction

    // A valid table for a selection mode, or 0 when the fields cannot fit the
    // links. Fields outside keep are dropped at random until they fit. BC_N
    // must be set first, since it sizes the best-choice payload, and so must
    // LATENT_WIDTH and AUTO_MAX_CELLS for modes 6 and 7.
    function bit draw_mode_table(tb_rng rng, int max_links, bit [`MT_FIELDS-1:0] keep, int new_mode);
      int spare [$];
      int total;
      int width;
      int pick;

      mode = new_mode;
      width = (new_mode == `MT_MODE_THRESHOLD) ? rng.range(`MT_REC_EMPTY_W, 200) : payload_width(new_mode);
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
        field_enable[k] = keep[k] || rng.chance((k == `MT_FIELD_POINTER) ? 30 : 85);
      field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      field_enable[`MT_FIELD_CRC] = keep[`MT_FIELD_CRC] || rng.chance(50);
      field_enable[`MT_FIELD_REPORT] = keep[`MT_FIELD_REPORT] || rng.chance(50);
      if (new_mode == `MT_MODE_THRESHOLD) field_enable[`MT_FIELD_POINTER] = 1'b1;
      if (sends_latents(new_mode)) field_enable[`MT_FIELD_MODE] = 1'b1;
      if (is_automatic(new_mode)) field_enable[`MT_FIELD_FLAGS] = 1'b1;
      payload_cap = width + (rng.chance(50) ? 0 : rng.range(1, 24));
      if (payload_cap > (1 << `MT_CAP_W) - 1) payload_cap = (1 << `MT_CAP_W) - 1;

      total = 0;
      for (int k = 0; k < `MT_FIELDS; k++) if (field_enable[k]) total += field_width(k);
      if (total > 32 * max_links) begin
        total -= payload_cap - width;
        payload_cap = width;
      end
      for (int k = 0; k < `MT_FIELDS; k++)
        if (k != `MT_FIELD_PAYLOAD && field_enable[k] && !keep[k] && !(new_mode == `MT_MODE_THRESHOLD && k == `MT_FIELD_POINTER) &&
            !(sends_latents(new_mode) && k == `MT_FIELD_MODE) && !(is_automatic(new_mode) && k == `MT_FIELD_FLAGS))
          spare.push_back(k);
      while (total > 32 * max_links && spare.size() > 0) begin
        pick = rng.range(0, spare.size() - 1);
        field_enable[spare[pick]] = 1'b0;
        total -= field_width(spare[pick]);
        spare.delete(pick);
      end
      if (total > 32 * max_links) return 1'b0;

      place_fields(rng, max_links, total);
      return 1'b1;
    endfunction

    function void draw_link_settings(tb_rng rng);
      lock_n = rng.range(1, 7);
      loss_n = rng.range(2, 7);
      link_enable = 12'hFFF;
      if (rng.chance(25)) link_enable[rng.range(0, 11)] = 1'b0;
      bc_n = rng.range(1, 16);
    endfunction

    function void draw_frame_words(tb_rng rng);
      header      = rng.next();
      idle_word   = rng.next();
      train_word  = rng.next();
      train_count = rng.range(1, 8);
    endfunction

    function void draw(tb_rng rng, int max_links, bit [`MT_FIELDS-1:0] keep);
      draw_datapath(rng);
      draw_table(rng, max_links, keep);
      draw_link_settings(rng);
      draw_frame_words(rng);
    endfunction

    function int field_value(bit [FRAME_BITS-1:0] frame, int kind);
      int value;
      value = 0;
      for (int b = 0; b < field_width(kind) && b < 31; b++)
        value[b] = frame[field_start[kind] + b];
      return value;
    endfunction

    function bit payload_zero(bit [FRAME_BITS-1:0] frame);
      for (int b = 0; b < payload_cap; b++)
        if (frame[field_start[`MT_FIELD_PAYLOAD] + b]) return 1'b0;
      return 1'b1;
    endfunction

    // Byte at a shadow address and the bits the register holds; 0 if unmapped
    function bit reg_byte(int address, output bit [7:0] value, output bit [7:0] used);
      int index;
      value = 8'h00;
      used  = 8'hFF;
      if ((address >= `MT_REG_FIELD_BASE && address < `MT_REG_PAYLOAD_CAP) ||
          address == `MT_REG_CRC_FIELD || address == `MT_REG_CRC_FIELD + 1 ||
          address == `MT_REG_REPORT_FIELD || address == `MT_REG_REPORT_FIELD + 1) begin
        if (address >= `MT_REG_REPORT_FIELD) index = `MT_FIELD_REPORT;
        else if (address >= `MT_REG_CRC_FIELD) index = `MT_FIELD_CRC;
        else index = (address - `MT_REG_FIELD_BASE) / 2;
        if (address % 2 == 0) begin
          value = 8'(field_start[index]);
        end else begin
          value = {field_enable[index], 6'd0, 1'(field_start[index] >> 8)};
          used  = 8'h81;
        end
        return 1'b1;
      end
      if (address >= `MT_REG_GAIN_BASE && address < `MT_REG_GAIN_BASE + 2 * `MT_CELLS) begin
        index = (address - `MT_REG_GAIN_BASE) / 2;
        value = 8'(gain[index] >> (8 * (address % 2)));
        used  = (address % 2 == 0) ? 8'hFF : 8'h07;
        value &= used;
        return 1'b1;
      end
      if (address >= `MT_REG_THRESH_BASE && address < `MT_REG_THRESH_BASE + 2 * `MT_CELLS) begin
        index = (address - `MT_REG_THRESH_BASE) / 2;
        value = 8'(threshold[index] >> (8 * (address % 2)));
        used  = (address % 2 == 0) ? 8'hFF : 8'h0F;
        value &= used;
        return 1'b1;
      end
      if (address >= `MT_REG_CONV_WEIGHT_BASE && address < `MT_REG_CONV_WEIGHT_BASE + `MT_CONV_WEIGHTS / 4) begin
        index = 4 * (address - `MT_REG_CONV_WEIGHT_BASE);
        value = {conv_weight[index+3], conv_weight[index+2], conv_weight[index+1], conv_weight[index]};
        return 1'b1;
      end
      if (address >= `MT_REG_CONV_SHIFT_BASE && address < `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS) begin
        value = 8'(conv_shift[address-`MT_REG_CONV_SHIFT_BASE]);
        used  = 8'h0F;
        return 1'b1;
      end
      if (address >= `MT_REG_DENSE_WEIGHT_BASE && address < `MT_REG_DENSE_WEIGHT_BASE + `MT_DENSE_WEIGHTS / 4) begin
        index = 4 * (address - `MT_REG_DENSE_WEIGHT_BASE);
        value = {dense_weight[index+3], dense_weight[index+2], dense_weight[index+1], dense_weight[index]};
        return 1'b1;
      end
      if (address >= `MT_REG_DENSE_SCALE_BASE && address < `MT_REG_DENSE_SCALE_BASE + `MT_LATENTS) begin
        value = 8'(dense_scale[address-`MT_REG_DENSE_SCALE_BASE]);
        used  = 8'h0F;
        return 1'b1;
      end
      if (address >= `MT_REG_DENSE_SHIFT_BASE && address < `MT_REG_DENSE_SHIFT_BASE + `MT_LATENTS) begin
        value = 8'(dense_shift[address-`MT_REG_DENSE_SHIFT_BASE]);
        used  = 8'h0F;
        return 1'b1;
      end
      if (address >= `MT_REG_IDLE_WORD && address < `MT_REG_IDLE_WORD + 4) begin
        value = 8'(idle_word >> (8 * (address - `MT_REG_IDLE_WORD)));
        return 1'b1;
      end
      if (address >= `MT_REG_TRAIN_WORD && address < `MT_REG_TRAIN_WORD + 4) begin
        value = 8'(train_word >> (8 * (address - `MT_REG_TRAIN_WORD)));
        return 1'b1;
      end
      case (address)
        `MT_REG_MODE:           begin value = 8'(mode);              used = 8'h07; end
        `MT_REG_LATENT_WIDTH:   begin value = 8'(latent_width);      used = 8'h0F; end
        `MT_REG_BC_N:           begin value = 8'(bc_n);              used = 8'h1F; end
        `MT_REG_OUT_LINKS:      begin value = 8'(out_links);         used = 8'h0F; end
        `MT_REG_LINK_ENABLE_LO: begin value = link_enable[7:0];      used = 8'hFF; end
        `MT_REG_LINK_ENABLE_HI: begin value = {4'd0, link_enable[11:8]}; used = 8'h0F; end
        `MT_REG_LOCK_N:         begin value = 8'(lock_n);            used = 8'h07; end
        `MT_REG_LOSS_N:         begin value = 8'(loss_n);            used = 8'h07; end
        `MT_REG_TAG_OFFSET:     begin value = 8'(tag_offset);        used = 8'h0F; end
        `MT_REG_TRAIN_COUNT:    begin value = 8'(train_count);       used = 8'hFF; end
        `MT_REG_HEADER:         begin value = header;                used = 8'hFF; end
        `MT_REG_PAYLOAD_CAP:    begin value = 8'(payload_cap);       used = 8'hFF; end
        `MT_REG_PAYLOAD_CAP + 1: begin value = 8'(payload_cap >> 8); used = 8'h01; end
        `MT_REG_AUTO_MAX_CELLS: begin value = 8'(auto_max_cells);    used = 8'h3F; end
        default: begin
          used = 8'h00;
          return 1'b0;
        end
      endcase
      value &= used;
      return 1'b1;
    endfunction
  endclass

  typedef enum int {
    SLOT_NORMAL,
    SLOT_MISSING,
    SLOT_OFF_PHASE,
    SLOT_DOUBLED
  } slot_kind_e;

  typedef enum int {
    LINK_ALIVE,
    LINK_DEAD_ZERO,
    LINK_DEAD_RANDOM
  } link_state_e;

  typedef enum int {
    CELLS_RANDOM,
    CELLS_SHOWER,
    CELLS_MAX,
    CELLS_ZERO,
    CELLS_PEDESTAL,
    CELLS_OCCUPANCY
  } cell_kind_e;

  // Charge codes of the 48 cells of one crossing
  class mt_cell_source;
    cell_kind_e      kind;
    local tb_rng     rng;
    local bit [6:0]  pedestal [`MT_CELLS];

    // Occupancy draws: the lowest code of each cell that meets its threshold,
    // and the Poisson mean of the number of cells above threshold
    bit [6:0]        boundary [`MT_CELLS];
    real             occupancy;
    int              usable [$];

    function new(tb_rng rng);
      this.rng = rng;
      kind = CELLS_RANDOM;
      foreach (pedestal[i]) pedestal[i] = 7'(rng.range(0, 20));
    endfunction

    static function int distance(int a, int b);
      int d_plane;
      int d_row;
      int d_col;
      int d;
      d_plane = (a / 16 > b / 16) ? a / 16 - b / 16 : b / 16 - a / 16;
      d_row   = ((a % 16) / 4 > (b % 16) / 4) ? (a % 16) / 4 - (b % 16) / 4 : (b % 16) / 4 - (a % 16) / 4;
      d_col   = (a % 4 > b % 4) ? a % 4 - b % 4 : b % 4 - a % 4;
      d = d_plane;
      if (d_row > d) d = d_row;
      if (d_col > d) d = d_col;
      return d;
    endfunction

    static function longint energy(bit [6:0] code, int gain);
      longint value;
      value = (code[6:3] == 0) ? longint'(code[2:0]) : longint'(8 + code[2:0]) << (code[6:3] - 1);
      return (value * gain) >> `MT_GAIN_FRAC;
    endfunction

    // Energy rises with the code at a fixed gain, so the cells at or above
    // boundary[i] are exactly those selected. Cells of a link disabled in
    // LINK_ENABLE are never drawn above threshold, since they always read zero,
    // and neither are cells left out of cells.
    function void set_boundaries(mt_tb_config layout, bit [`MT_CELLS-1:0] cells = '1);
      usable.delete();
      foreach (boundary[i]) begin
        if (layout.link_enable[i/`MT_CELLS_PER_LINK] && cells[i]) usable.push_back(i);
        boundary[i] = 7'h7F;
        for (int c = 126; c >= 0; c--) if (energy(7'(c), layout.gain[i]) >= layout.threshold[i]) boundary[i] = 7'(c);
        if (layout.threshold[i] < 1 || energy(boundary[i], layout.gain[i]) < layout.threshold[i])
          $fatal(1, "cell %0d: threshold %0d cannot be both met and missed at gain %0d", i, layout.threshold[i],
                 layout.gain[i]);
      end
    endfunction

    // A threshold for each cell that falls between two codes at its gain.
    // Gains below 64 are raised first, so that some code meets 4095.
    static function void draw_thresholds(tb_rng rng, mt_tb_config layout);
      int code;
      foreach (layout.threshold[i]) begin
        if (layout.gain[i] < 64) layout.gain[i] = rng.range(64, (1 << `MT_GAIN_W) - 1);
        do code = rng.range(1, 127);
        while (energy(7'(code), layout.gain[i]) > (1 << `MT_THRESH_W) - 1 ||
               energy(7'(code), layout.gain[i]) == energy(7'(code - 1), layout.gain[i]));
        layout.threshold[i] = rng.range(int'(energy(7'(code - 1), layout.gain[i])) + 1,
                                        int'(energy(7'(code), layout.gain[i])));
      end
    endfunction

    // Loads planned from a front-end period on, so that a new table's load
    // starts with its commit crossing
    local longint             plan_from [$];
    local real                plan_bits [$];
    local mt_tb_config        plan_layout [$];
    local bit [`MT_CELLS-1:0] plan_cells [$];

    function void plan_load(longint period, mt_tb_config layout, real bits, bit [`MT_CELLS-1:0] cells = '1);
      mt_tb_config copy;
      copy = new();
      copy.copy_from(layout);
      plan_from.push_back(period);
      plan_bits.push_back(bits);
      plan_layout.push_back(copy);
      plan_cells.push_back(cells);
    endfunction

    function void start_period(longint number);
      while (plan_from.size() > 0 && plan_from[0] <= number) begin
        set_boundaries(plan_layout[0], plan_cells[0]);
        set_record_bits(plan_bits[0]);
        kind = CELLS_OCCUPANCY;
        void'(plan_from.pop_front());
        void'(plan_bits.pop_front());
        void'(plan_layout.pop_front());
        void'(plan_cells.pop_front());
      end
    endfunction

    function real uniform();
      return (real'(rng.next()) + 0.5) / 4294967296.0;
    endfunction

    function int poisson(real mean);
      real limit;
      real product;
      int  count;
      limit = $exp(-mean);
      product = uniform();
      count = 0;
      while (product > limit) begin
        count++;
        product *= uniform();
      end
      return count;
    endfunction

    // Mean of a Poisson count cut at cap cells
    static function real capped_mean(real lambda, int cap);
      real term;
      real below;
      real mean;
      term = $exp(-lambda);
      below = 0.0;
      mean = 0.0;
      for (int k = 0; k < cap; k++) begin
        below += term;
        mean += k * term;
        term = term * lambda / (k + 1);
      end
      return mean + cap * (1.0 - below);
    endfunction

    // Poisson mean that gives records of this many bits on average
    function void set_record_bits(real bits);
      real cells;
      real low;
      real high;
      cells = (bits - `MT_REC_EMPTY_W) / `MT_CODE_W;
      low = 0.0;
      high = 150.0;
      repeat (60) begin
        if (capped_mean((low + high) / 2, usable.size()) < cells) low = (low + high) / 2;
        else high = (low + high) / 2;
      end
      occupancy = (low + high) / 2;
    endfunction

    function void fill(ref bit [6:0] codes [`MT_CELLS]);
      int peak;
      int peak_exp;
      int exponent;
      int count;
      int pick;
      int held;
      int order [`MT_CELLS];
      case (kind)
        CELLS_ZERO:     foreach (codes[i]) codes[i] = 7'h00;
        CELLS_MAX:      foreach (codes[i]) codes[i] = 7'h7F;
        CELLS_PEDESTAL: codes = pedestal;
        CELLS_OCCUPANCY: begin
          count = poisson(occupancy);
          if (count > usable.size()) count = usable.size();
          foreach (usable[i]) order[i] = usable[i];
          for (int i = 0; i < count; i++) begin
            pick = rng.range(i, usable.size() - 1);
            held = order[i];
            order[i] = order[pick];
            order[pick] = held;
          end
          foreach (codes[i]) codes[i] = 7'(rng.range(0, boundary[i] - 1));
          for (int i = 0; i < count; i++) codes[order[i]] = 7'(rng.range(boundary[order[i]], 127));
        end
        CELLS_SHOWER: begin
          peak     = rng.range(0, `MT_CELLS - 1);
          peak_exp = rng.range(6, 15);
          foreach (codes[i]) begin
            exponent = peak_exp - 3 * distance(i, peak) - rng.range(0, 1);
            if (exponent > 0) codes[i] = {4'(exponent), 3'(rng.next())};
            else codes[i] = 7'(rng.range(0, 3));
          end
        end
        default:        foreach (codes[i]) codes[i] = 7'(rng.next());
      endcase
    endfunction
  endclass

  // Records of the threshold-sum stream, read back from the frames. A meter
  // syncs on a record pointer and then follows the record lengths. At frame m
  // the queue holds records up to m - 1 at most, so the stream ends there once
  // record m - 1 is complete and the rest of the payload is fill.
  class mt_stream_meter;
    string  name;
    int     depth;
    bit     synced;
    bit     in_record;
    bit     record_bits [$];
    int     record_length;
    int     record_frame;
    int     last_crossing;
    // Crossing numbers that an early relock passes over, which have no record
    bit     passed_over [int];
    string  problems [$];
    int     problem_count;

    int     frames;
    int     records;
    int     truncated;
    longint record_bits_total;
    int     wait_min;
    int     wait_max;
    longint wait_total;
    int     wait_count [BUF_DEPTH_MAX + 2];
    bit     link_error_of [int];

    function new(string name, int depth);
      this.name  = name;
      this.depth = depth;
      problem_count = 0;
      clear();
      resync();
    endfunction

    function void clear();
      frames            = 0;
      records           = 0;
      truncated         = 0;
      record_bits_total = 0;
      wait_min          = 1 << 30;
      wait_max          = -1;
      wait_total        = 0;
      foreach (wait_count[i]) wait_count[i] = 0;
      link_error_of.delete();
    endfunction

    function void resync();
      synced    = 1'b0;
      in_record = 1'b0;
      record_bits.delete();
    endfunction

    local function void problem(string text);
      problems.push_back($sformatf("%s stream: %s", name, text));
      problem_count++;
      resync();
    endfunction

    // Crossing of the record that follows the last one read
    local function int next_crossing();
      int next;
      next = (last_crossing + 1) % `MT_CROSSINGS;
      if (passed_over.exists(next)) next = (next + 1) % `MT_CROSSINGS;
      return next;
    endfunction

    local function int record_field(int first, int width);
      int value;
      value = 0;
      for (int b = 0; b < width; b++) value[b] = record_bits[first+b];
      return value;
    endfunction

    local function void finish_record();
      int crossing;
      int count;
      int mapped;
      int waited;
      crossing = record_field(0, `MT_CNUM_W);
      count    = record_field(`MT_CNUM_W, `MT_REC_COUNT_W);
      mapped   = 0;
      for (int i = 0; i < `MT_CELLS; i++) mapped += record_bits[`MT_REC_HDR_W+i];
      if (mapped != count) begin
        problem($sformatf("record of crossing %0d has %0d cells in its map and a count of %0d", crossing, mapped,
                          count));
        return;
      end
      if (last_crossing >= 0 && crossing != next_crossing()) begin
        problem($sformatf("record of crossing %0d follows the record of crossing %0d", crossing, last_crossing));
        return;
      end
      waited = (record_frame - crossing + `MT_CROSSINGS) % `MT_CROSSINGS;
      if (waited < 1 || waited > depth) problem_count++;
      if (waited < 1 || waited > depth)
        problems.push_back($sformatf("%s stream: record of crossing %0d starts in the frame of crossing %0d, %0d crossings later (BUF_DEPTH %0d)",
                                     name, crossing, record_frame, waited, depth));
      records++;
      truncated += record_bits[`MT_CNUM_W+`MT_REC_COUNT_W];
      record_bits_total += record_length;
      link_error_of[crossing] = record_bits[`MT_CNUM_W+`MT_REC_COUNT_W+1];
      if (waited < wait_min) wait_min = waited;
      if (waited > wait_max) wait_max = waited;
      wait_total += waited;
      wait_count[(waited > depth + 1) ? depth + 1 : waited]++;
      last_crossing = crossing;
      in_record = 1'b0;
      record_bits.delete();
    endfunction

    function void frame(mt_tb_config layout, bit [FRAME_BITS-1:0] bits, int crossing);
      int cap;
      int start;
      int pointer;
      int first_start;
      int position;
      cap     = layout.payload_cap;
      start   = layout.field_start[`MT_FIELD_PAYLOAD];
      pointer = layout.field_value(bits, `MT_FIELD_POINTER);
      frames++;
      if (crossing < 0) begin
        resync();
        return;
      end
      position = 0;
      if (!synced) begin
        if (pointer == `MT_POINTER_NONE) return;
        if (pointer >= cap) begin
          problem($sformatf("record pointer %0d beyond the payload of %0d bits", pointer, cap));
          return;
        end
        synced = 1'b1;
        last_crossing = -1;
        position = pointer;
      end
      first_start = `MT_POINTER_NONE;
      while (position < cap) begin
        if (!in_record) begin
          if (last_crossing >= 0 && next_crossing() == crossing) break;
          in_record = 1'b1;
          record_length = `MT_REC_EMPTY_W;
          record_frame = crossing;
          if (first_start == `MT_POINTER_NONE) first_start = position;
        end
        record_bits.push_back(bits[start+position]);
        position++;
        if (record_bits.size() == `MT_CNUM_W + `MT_REC_COUNT_W) begin
          if (record_field(`MT_CNUM_W, `MT_REC_COUNT_W) > `MT_CELLS) begin
            problem($sformatf("record count %0d in the frame of crossing %0d",
                              record_field(`MT_CNUM_W, `MT_REC_COUNT_W), crossing));
            return;
          end
          record_length = `MT_REC_EMPTY_W + `MT_CODE_W * record_field(`MT_CNUM_W, `MT_REC_COUNT_W);
        end
        if (record_bits.size() == record_length) begin
          finish_record();
          if (!synced) return;
        end
      end
      for (int b = position; b < cap; b++)
        if (bits[start+b]) begin
          problem($sformatf("payload bit %0d set after the queue ran empty in the frame of crossing %0d", b, crossing));
          return;
        end
      if (pointer != first_start)
        problem($sformatf("frame of crossing %0d has record pointer %0d, the stream gives %0d", crossing, pointer,
                          first_start));
    endfunction

    function real share();
      return (records == 0) ? 1.0 : real'(truncated) / records;
    endfunction

    function string summary();
      string text;
      text = $sformatf("%s stream: %0d frames, %0d records, mean %0.1f bits, %0d truncated (share %0.6f), %0d problems",
                       name, frames, records, (records == 0) ? 0.0 : real'(record_bits_total) / records, truncated,
                       share(), problem_count);
      if (wait_max >= 0) begin
        text = {text, $sformatf(", wait %0d to %0d crossings (mean %0.2f), by wait:", wait_min, wait_max,
                                real'(wait_total) / records)};
        for (int w = 1; w <= depth; w++) text = {text, $sformatf(" %0d", wait_count[w])};
      end
      return text;
    endfunction
  endclass

  // Frames of the threshold-sum tests as the scoreboard compares them: the
  // stream read from the expected and from the block's frames, and the flag
  // and empty payload of the frames the discard rules name.
  class mt_threshold_watch;
    mt_stream_meter expected_meter;
    mt_stream_meter block_meter;
    string          problems [$];
    local longint      table_from [$];
    local mt_tb_config table_of [$];
    local longint      resync_at [longint];
    local longint      skip_until [longint];
    local longint      skipping_until;
    local bit          expect_flag [longint];
    local bit          expect_empty [longint];
    int                direct_checks;

    function new(int depth);
      expected_meter = new("expected", depth);
      block_meter    = new("block", depth);
      skipping_until = -1;
      direct_checks  = 0;
      expected_misses = 0;
    endfunction

    // The table of the frames from cycle at on
    function void plan_table(longint at, mt_tb_config layout);
      mt_tb_config copy;
      copy = new();
      copy.copy_from(layout);
      table_from.push_back(at);
      table_of.push_back(copy);
    endfunction

    function void plan_resync(longint at);
      resync_at[at] = at;
    endfunction

    // Training frames from cycle at to last, not read as stream
    function void plan_skip(longint at, longint last);
      skip_until[at] = last;
    endfunction

    function void plan_check(longint at, bit flag, bit empty);
      expect_flag[at]  = flag;
      expect_empty[at] = empty;
    endfunction

    function int pending_checks();
      return expect_flag.size();
    endfunction

    int                expected_misses;

    local function void check(string whose, mt_tb_config layout, bit [FRAME_BITS-1:0] bits, longint at);
      int flags;
      flags = layout.field_value(bits, `MT_FIELD_FLAGS);
      if (whose == "expected" && (flags[`MT_FLAG_TRUNC] != expect_flag[at] || (expect_empty[at] &&
          layout.mode == `MT_MODE_THRESHOLD && (!layout.payload_zero(bits) ||
          layout.field_value(bits, `MT_FIELD_POINTER) != `MT_POINTER_NONE))))
        expected_misses++;
      if (flags[`MT_FLAG_TRUNC] != expect_flag[at])
        problems.push_back($sformatf("%s frame at cycle %0d: truncation flag %0d, the discard rules give %0d", whose,
                                     at, flags[`MT_FLAG_TRUNC], expect_flag[at]));
      if (expect_empty[at] && layout.mode == `MT_MODE_THRESHOLD &&
          (!layout.payload_zero(bits) || layout.field_value(bits, `MT_FIELD_POINTER) != `MT_POINTER_NONE))
        problems.push_back($sformatf("%s frame at cycle %0d takes payload bits, the discard rules give none", whose,
                                     at));
    endfunction

    function void frame(longint at, int crossing, bit [FRAME_BITS-1:0] expected, bit [FRAME_BITS-1:0] got);
      mt_tb_config layout;
      while (table_from.size() > 1 && table_from[1] <= at) begin
        void'(table_from.pop_front());
        void'(table_of.pop_front());
      end
      if (table_from.size() == 0 || table_from[0] > at) return;
      layout = table_of[0];
      if (skip_until.exists(at)) begin
        skipping_until = skip_until[at];
        skip_until.delete(at);
      end
      if (resync_at.exists(at) || at <= skipping_until || layout.mode != `MT_MODE_THRESHOLD) begin
        expected_meter.resync();
        block_meter.resync();
        resync_at.delete(at);
      end
      if (expect_flag.exists(at)) begin
        if (!layout.field_enable[`MT_FIELD_FLAGS]) $fatal(1, "frame check at cycle %0d without the flags field", at);
        check("expected", layout, expected, at);
        check("block", layout, got, at);
        expect_flag.delete(at);
        expect_empty.delete(at);
        direct_checks++;
      end
      if (at > skipping_until && layout.mode == `MT_MODE_THRESHOLD) begin
        expected_meter.frame(layout, expected, crossing);
        block_meter.frame(layout, got, crossing);
      end
      foreach (expected_meter.problems[i]) problems.push_back(expected_meter.problems[i]);
      foreach (block_meter.problems[i]) problems.push_back(block_meter.problems[i]);
      expected_meter.problems.delete();
      block_meter.problems.delete();
    endfunction
  endclass

  typedef enum int {
    I2C_WRITE,
    I2C_READ,
    I2C_READ_CURRENT,
    I2C_PROBE,
    I2C_SCRIPT
  } i2c_kind_e;

  // Bus timing of a request: phases at the minimum with SDA moved anywhere
  // allowed, every SDA change exactly at one of its limits, or phases of one
  // to three minimums
  typedef enum int {
    I2C_TIMING_RANDOM,
    I2C_TIMING_LIMITS,
    I2C_TIMING_SLOW
  } i2c_timing_e;

  // Pulses shorter than the target's filter, put into every bit of a step
  typedef enum int {
    GLITCH_NONE,
    GLITCH_SCL_HIGH,
    GLITCH_SCL_LOW,
    GLITCH_SDA
  } i2c_glitch_e;

  typedef enum int {
    STEP_START,
    STEP_STOP,
    STEP_SEND,
    STEP_BITS,
    STEP_RECEIVE
  } i2c_step_e;

  // One step of a scripted transaction. A sent byte may be a register write
  // (address) or be followed by a byte read (read_address). A received byte is
  // read from address and may be followed by another (more, read_address).
  // reset_bit names the bit (7 to 0, or 8 for the acknowledge) in which a
  // test resets the block; the controller gives the cycle SCL rises for it.
  // reset_low_bit does the same for the SCL low phase before that bit's
  // rise, and gives the cycle SCL falls.
  class mt_i2c_step;
    i2c_step_e   kind;
    bit [7:0]    value;
    int          bits;
    int          ack;
    int          address;
    int          read_address;
    bit          more;
    i2c_glitch_e glitch;
    int          reset_bit;
    int          reset_low_bit;

    function new(i2c_step_e kind);
      this.kind     = kind;
      value         = 8'h00;
      bits          = 8;
      ack           = -1;
      address       = -1;
      read_address  = -1;
      more          = 1'b0;
      glitch        = GLITCH_NONE;
      reset_bit     = -1;
      reset_low_bit = -1;
    endfunction
  endclass

  // One I2C transaction, queued for the controller model
  class mt_i2c_request;
    i2c_kind_e   kind;
    int          address;
    int          count;
    bit [7:0]    data [$];
    longint      last_rise_at;
    longint      start_at;
    longint      first_read_cycle;
    bit          done;
    i2c_timing_e timing;
    mt_i2c_step  steps [$];
    int          pointer_after;

    function new(i2c_kind_e kind, int address, int count = 0);
      this.kind     = kind;
      this.address  = address;
      this.count    = count;
      last_rise_at  = -1;
      start_at      = -1;
      done          = 1'b0;
      timing        = I2C_TIMING_RANDOM;
      pointer_after = -1;
    endfunction

    // Script building
    function mt_i2c_step add(i2c_step_e kind);
      mt_i2c_step step;
      step = new(kind);
      steps.push_back(step);
      return step;
    endfunction

    function void start();
      void'(add(STEP_START));
    endfunction

    function void stop();
      void'(add(STEP_STOP));
    endfunction

    // A byte from the controller; ack is 1 (acknowledge expected), 0 (none
    // expected) or -1 (not checked)
    function mt_i2c_step send(bit [7:0] value, int ack, int address = -1, int read_address = -1);
      mt_i2c_step step;
      step              = add(STEP_SEND);
      step.value        = value;
      step.ack          = ack;
      step.address      = address;
      step.read_address = read_address;
      return step;
    endfunction

    // The first `bits` bits of a byte, cut by the step after it. After seven
    // bits a STOP or START completes the byte, which is then written to
    // `address` if that is set.
    function void partial(bit [7:0] value, int bits, int address = -1);
      mt_i2c_step step;
      step         = add(STEP_BITS);
      step.value   = value;
      step.bits    = bits;
      step.address = address;
    endfunction

    // A byte from the target at `address`, then the controller's acknowledge
    // when another byte follows from `next_address`
    function mt_i2c_step receive(int address, bit more, int next_address = -1);
      mt_i2c_step step;
      step              = add(STEP_RECEIVE);
      step.address      = address;
      step.more         = more;
      step.read_address = more ? next_address : -1;
      return step;
    endfunction
  endclass

  // Stimulus writer (pass A), stimulus compare and scoreboard (pass B)
  class mt_tb_log;
    string test;
    int    seed;
    bit    with_dut;
    int    max_links;
    int    errors;
    bit    stop_at_first;
    int    frames_checked;
    int    reads_checked;
    int    records;
    string first_error;
    mt_threshold_watch threshold_watch;

    local int                   stim_fd;
    local int                   stim_line;
    local bit                   stim_diverged;
    local string                pending [$];
    local bit [FRAME_BITS-1:0]  expected_frame [longint];
    local int                   expected_addr [longint];
    local bit [7:0]             expected_data [longint];

    // Counts the model cannot see, such as upsets injected by a test, added to
    // what the expected file gives for a register
    int unsigned                read_offset [int];

    function new(string test, int seed, bit with_dut, int max_links);
      this.test      = test;
      this.seed      = seed;
      this.with_dut  = with_dut;
      this.max_links = max_links;
      errors         = 0;
      stop_at_first  = 1'b0;
      frames_checked = 0;
      reads_checked  = 0;
      records        = 0;
      stim_line      = 0;
      stim_diverged  = 1'b0;
      first_error    = "";
    endfunction

    function void error(string text);
      errors++;
      if (errors == 1) first_error = text;
      if (errors <= 30) $display("MISMATCH test %s: %s", test, text);
      if (stop_at_first) $fatal(1, "test %s stopped at its first mismatch", test);
    endfunction

    static function void split(string line, ref string words [$]);
      string word;
      byte   c;
      words.delete();
      word = "";
      for (int i = 0; i < line.len(); i++) begin
        c = line.getc(i);
        if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(c)};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    // Next record of the pass-A stimulus file, comments skipped
    local function string next_stim_line();
      string line;
      string words [$];
      while (!$feof(stim_fd)) begin
        line = "";
        if ($fgets(line, stim_fd) == 0) break;
        stim_line++;
        split(line, words);
        if (words.size() == 0 || words[0].getc(0) == "#") continue;
        line = words[0];
        for (int i = 1; i < words.size(); i++) line = {line, " ", words[i]};
        return line;
      end
      return "";
    endfunction

    function bit open_stimulus(string path);
      stim_fd = $fopen(path, with_dut ? "r" : "w");
      if (stim_fd == 0) return 1'b0;
      if (!with_dut) $fdisplay(stim_fd, "# mt_conc top-level test %s, seed %0d", test, seed);
      return 1'b1;
    endfunction

    function bit load_expected(string path);
      int                  fd;
      int                  line_number;
      string               line;
      string               words [$];
      longint              at;
      bit [FRAME_BITS-1:0] frame;
      fd = $fopen(path, "r");
      if (fd == 0) return 1'b0;
      line_number = 0;
      while (!$feof(fd)) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        line_number++;
        split(line, words);
        if (words.size() == 0 || words[0].getc(0) == "#" || words[0] == "note") continue;
        if (words[0] == "frame" && words.size() == 2 + max_links) begin
          at = words[1].atoi();
          frame = '0;
          for (int k = 0; k < max_links; k++) frame[32*k+:32] = words[2+k].atohex();
          if (expected_frame.exists(at)) error($sformatf("expected file line %0d: second frame at cycle %0d", line_number, at));
          expected_frame[at] = frame;
        end else if (words[0] == "read" && words.size() == 4) begin
          at = words[1].atoi();
          expected_addr[at] = words[2].atoi();
          expected_data[at] = words[3].atohex();
        end else begin
          error($sformatf("expected file line %0d not understood: %s", line_number, line));
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    // Records are collected per cycle and put out in a fixed order, so that
    // the order of processes within a cycle never shows in the file.
    function void stim(string text);
      pending.push_back(text);
    endfunction

    function void flush();
      string kinds [7] = '{"param", "reset", "strobe", "i2c_write", "i2c_read", "upset", "record_map"};
      string words [$];
      foreach (kinds[k]) begin
        foreach (pending[i]) begin
          split(pending[i], words);
          if (words[0] == kinds[k]) put(pending[i]);
        end
      end
      pending.delete();
    endfunction

    local function void put(string text);
      string previous;
      records++;
      if (!with_dut) begin
        $fdisplay(stim_fd, "%s", text);
        return;
      end
      if (stim_diverged) return;
      previous = next_stim_line();
      if (previous != text) begin
        stim_diverged = 1'b1;
        error($sformatf("stimulus differs from pass A at its line %0d: pass A has '%s', pass B drives '%s'",
                        stim_line, previous, text));
      end
    endfunction

    // The expected frame at a cycle, while the scoreboard has not taken it yet
    function bit expected_at(longint at, output bit [FRAME_BITS-1:0] frame);
      frame = '0;
      if (!expected_frame.exists(at)) return 1'b0;
      frame = expected_frame[at];
      return 1'b1;
    endfunction

    function void check_cycle(longint at, logic strobe, logic [FRAME_BITS-1:0] frame, int crossing,
                              bit in_reset);
      bit [FRAME_BITS-1:0] expected;
      int                  shown;
      if (in_reset) begin
        if (expected_frame.exists(at)) begin
          error($sformatf("expected file has a frame at cycle %0d, while the block is in reset", at));
          expected_frame.delete(at);
        end
        return;
      end
      if (strobe === 1'b0) begin
        if (expected_frame.exists(at)) begin
          error($sformatf("no frame at cycle %0d (crossing %0d), one is expected", at, crossing));
          expected_frame.delete(at);
        end
        return;
      end
      // Outputs are reset synchronously, so they are known from the second edge of reset on
      if (strobe !== 1'b1) begin
        if (at >= 2) error($sformatf("m_link_strobe is %b at cycle %0d", strobe, at));
        return;
      end
      if (!expected_frame.exists(at)) begin
        error($sformatf("unexpected frame at cycle %0d (crossing %0d)", at, crossing));
        return;
      end
      expected = expected_frame[at];
      expected_frame.delete(at);
      frames_checked++;
      if (threshold_watch != null) begin
        threshold_watch.frame(at, crossing, expected, frame);
        foreach (threshold_watch.problems[i]) error(threshold_watch.problems[i]);
        threshold_watch.problems.delete();
      end
      shown = 0;
      for (int k = 0; k < max_links; k++) begin
        if (frame[32*k+:32] !== expected[32*k+:32]) begin
          if (shown < 3)
            error($sformatf("frame at cycle %0d (crossing %0d), link %0d: expected %08h, got %08h",
                            at, crossing, k, expected[32*k+:32], frame[32*k+:32]));
          shown++;
        end
      end
    endfunction

    function void check_read(longint at, int address, logic [7:0] data);
      if (!expected_addr.exists(at)) begin
        error($sformatf("I2C read of %04h at cycle %0d is not in the expected file", address, at));
        return;
      end
      if (expected_addr[at] != address)
        error($sformatf("I2C read at cycle %0d: expected file has address %0d, the read was of %0d",
                        at, expected_addr[at], address));
      else if (data !== expected_data[at] + 8'(read_offset.exists(address) ? read_offset[address] : 0))
        error($sformatf("I2C read of %04h at cycle %0d: expected %02h, got %02h",
                        address, at, expected_data[at] + 8'(read_offset.exists(address) ? read_offset[address] : 0),
                        data));
      expected_addr.delete(at);
      reads_checked++;
    endfunction

    // A read cut by a reset: only the bits in `known` were sent before it
    function void check_read_bits(longint at, int address, logic [7:0] data, bit [7:0] known);
      if (!expected_addr.exists(at)) begin
        error($sformatf("I2C read of %04h at cycle %0d is not in the expected file", address, at));
        return;
      end
      if (expected_addr[at] != address)
        error($sformatf("I2C read at cycle %0d: expected file has address %0d, the read was of %0d",
                        at, expected_addr[at], address));
      else if ((data & known) !== (expected_data[at] & known))
        error($sformatf("I2C read of %04h at cycle %0d cut by a reset: bits %02h expected %02h, got %02h",
                        address, at, known, expected_data[at] & known, data & known));
      expected_addr.delete(at);
      reads_checked++;
    endfunction

    function void finish(longint end_cycle);
      string  rest;
      longint at;
      flush();
      put($sformatf("end %0d", end_cycle));
      if (!with_dut) begin
        $fclose(stim_fd);
      end else begin
        rest = stim_diverged ? "" : next_stim_line();
        if (rest != "") error($sformatf("pass A has more records than pass B drove: '%s'", rest));
        $fclose(stim_fd);
        if (expected_frame.first(at)) error($sformatf("expected frame at cycle %0d, past the last checked cycle", at));
        if (expected_addr.first(at)) error($sformatf("expected read at cycle %0d was never made", at));
        if (frames_checked == 0) error("no frame was checked");
      end
    endfunction
  endclass

  mt_tb_log tb_log;

endpackage
