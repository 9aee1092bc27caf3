// Automatic mode choice (modes 6 and 7) tests, included inside mt_conc_tests

    // AUTO_MAX_CELLS of the shadow and of the buffer group. The register sits
    // outside the blocks that write_settings covers, so the tests keep it here.
    int shadow_limit = `MT_RST_AUTO_MAX_CELLS;
    int active_limit = `MT_RST_AUTO_MAX_CELLS;

    task write_limit(int limit);
      write_reg(`MT_REG_AUTO_MAX_CELLS, 8'(limit) | (rng.chance(30) ? 8'(rng.next()) & 8'hC0 : 8'h00));
    endtask

    function int latent_code(int mode);
      return (mode == `MT_MODE_AUTO_B) ? `MT_MODE_ENCODER_B : `MT_MODE_ENCODER;
    endfunction

    // Largest AUTO_MAX_CELLS whose record fits beside the mode and flags
    // fields and `other` more bits of fields
    function int largest_limit(int other = 0);
      int most;
      most = (32 * MAX_LINKS - `MT_MODE_W - `MT_FLAGS_W - other - `MT_REC_EMPTY_W) / `MT_ECODE_W;
      if (most > (1 << `MT_CAP_W) - 1) most = (1 << `MT_CAP_W) - 1;
      return (most > `MT_CELLS) ? `MT_CELLS : most;
    endfunction

    // A valid table for mode 6 or 7: the mode, flags and payload fields, the
    // kept fields, and others at random while they fit. P holds the longest
    // record the limit allows and the 16 latents.
    function bit auto_table(mt_tb_config next, int mode, int limit, bit [`MT_FIELDS-1:0] keep,
                            int width_min = `MT_LW_MIN);
      int spare [$];
      int fixed;
      int room;
      int need;
      int most;
      int pick;
      next.mode = mode;
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
        next.field_enable[k] = keep[k] || rng.chance((k == `MT_FIELD_POINTER) ? 40 : 75);
      next.field_enable[`MT_FIELD_MODE] = 1'b1;
      next.field_enable[`MT_FIELD_FLAGS] = 1'b1;
      next.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      next.field_enable[`MT_FIELD_CRC] = keep[`MT_FIELD_CRC] || rng.chance(50);
      next.field_enable[`MT_FIELD_REPORT] = keep[`MT_FIELD_REPORT] || rng.chance(50);
      need = record_width(limit);
      if (need < `MT_LATENTS * width_min) need = `MT_LATENTS * width_min;

      fixed = 0;
      for (int k = 0; k < `MT_FIELDS; k++) begin
        if (!next.field_enable[k] || k == `MT_FIELD_PAYLOAD) continue;
        fixed += next.field_width(k);
        if (!keep[k] && k != `MT_FIELD_MODE && k != `MT_FIELD_FLAGS) spare.push_back(k);
      end
      while (32 * MAX_LINKS - fixed < need && spare.size() > 0) begin
        pick = rng.range(0, spare.size() - 1);
        next.field_enable[spare[pick]] = 1'b0;
        fixed -= next.field_width(spare[pick]);
        spare.delete(pick);
      end
      room = 32 * MAX_LINKS - fixed;
      if (room > (1 << `MT_CAP_W) - 1) room = (1 << `MT_CAP_W) - 1;
      if (room < need) return 1'b0;

      most = room / `MT_LATENTS;
      if (most > `MT_LW_MAX) most = `MT_LW_MAX;
      next.latent_width = rng.range(width_min, most);
      need = record_width(limit);
      if (need < `MT_LATENTS * next.latent_width) need = `MT_LATENTS * next.latent_width;
      next.payload_cap = need;
      if (room > need && rng.chance(50)) next.payload_cap += rng.range(1, (room - need < 24) ? room - need : 24);
      next.place_fields(rng, MAX_LINKS, fixed + next.payload_cap);
      return 1'b1;
    endfunction

    // Thresholds between two codes at each cell's gain, half of them equal to
    // the energy of the upper code, so that a cell at that code meets its
    // threshold with no margin
    function void auto_thresholds(mt_tb_config next);
      mt_cell_source::draw_thresholds(rng, next);
      foreach (next.threshold[i]) begin
        if (!rng.chance(50)) continue;
        for (int c = 0; c < 128; c++) begin
          if (mt_cell_source::energy(7'(c), next.gain[i]) >= next.threshold[i]) begin
            next.threshold[i] = int'(mt_cell_source::energy(7'(c), next.gain[i]));
            break;
          end
        end
      end
    endfunction

    function mt_tb_config draw_config_auto(int mode, int limit, bit [`MT_FIELDS-1:0] keep, bit all_links,
                                           int width_min = `MT_LW_MIN);
      mt_tb_config next;
      next = new();
      next.draw_datapath(rng);
      if (mode == `MT_MODE_AUTO_B) next.draw_weights_b(rng);
      next.draw_link_settings(rng);
      if (all_links) next.link_enable = 12'hFFF;
      next.draw_frame_words(rng);
      auto_thresholds(next);
      if (!auto_table(next, mode, limit, keep, width_min))
        $fatal(1, "no table for mode %0d at AUTO_MAX_CELLS %0d fits %0d links", mode, limit, MAX_LINKS);
      next.tag_offset = u_source.fe_delay;
      return next;
    endfunction

    // Frames of the automatic modes: the table and limit of every frame, and
    // what the tests know of some crossings, by frame cycle
    longint      auto_from       [$];
    mt_tb_config auto_layout     [$];
    int          auto_limit_of   [$];
    bit          auto_watched    = 1'b0;
    bit          auto_train      [longint];
    bit          auto_link_error [longint];
    bit [47:0]   known_mask      [longint];
    bit [47:0]   known_care      [longint];
    bit          codes_known     [longint];
    bit [6:0]    known_codes     [`MT_CELLS];

    // Counts of the frames checked
    int          auto_frames     = 0;
    int          auto_records    = 0;
    int          auto_latents    = 0;
    int          auto_trainings  = 0;
    int          zero_records    = 0;
    int          full_records    = 0;
    int          known_records   [`MT_CELLS + 1];
    int          known_latents   [`MT_CELLS + 1];
    longint      share_from      = -1;
    longint      share_until     = -1;
    int          share_records   = 0;
    int          share_latents   = 0;
    int          frames_shown    = 0;
    int          count_zero_from = 0;

    function void plan_auto(longint from, mt_tb_config layout, int limit);
      mt_tb_config copy;
      copy = new();
      copy.copy_from(layout);
      auto_from.push_back(from);
      auto_layout.push_back(copy);
      auto_limit_of.push_back(limit);
    endfunction

    function int payload_bits(mt_tb_config layout, bit [FRAME_BITS-1:0] frame, int first, int width);
      int value;
      value = 0;
      for (int b = 0; b < width; b++) value[b] = frame[layout.field_start[`MT_FIELD_PAYLOAD]+first+b];
      return value;
    endfunction

    function bit [47:0] frame_map(mt_tb_config layout, bit [FRAME_BITS-1:0] frame);
      bit [47:0] map;
      for (int i = 0; i < `MT_CELLS; i++) map[i] = frame[layout.field_start[`MT_FIELD_PAYLOAD]+`MT_REC_HDR_W+i];
      return map;
    endfunction

    // Lowest payload bit from `first` up that is set, or -1
    function int payload_set_from(mt_tb_config layout, bit [FRAME_BITS-1:0] frame, int first);
      for (int b = first; b < layout.payload_cap; b++)
        if (frame[layout.field_start[`MT_FIELD_PAYLOAD]+b]) return b;
      return -1;
    endfunction

    function string frame_text(bit [FRAME_BITS-1:0] frame);
      string text;
      text = "";
      for (int k = 0; k < MAX_LINKS; k++) text = {text, $sformatf(" %08h", frame[32*k+:32])};
      return text;
    endfunction

    function void show_record_frame(string what, longint at, mt_tb_config layout, bit [FRAME_BITS-1:0] frame);
      $display("%s: frame at cycle %0d:%s", what, at, frame_text(frame));
      $display("%s:   mode field %0d, flags %01h, module sum code %s, record crossing %0d, count %0d, bits 18 to 20 %0d%0d%0d, map %012h, payload bits from %0d on %s",
               what, layout.field_value(frame, `MT_FIELD_MODE), layout.field_value(frame, `MT_FIELD_FLAGS),
               layout.field_enable[`MT_FIELD_SUM] ? $sformatf("%02h", layout.field_value(frame, `MT_FIELD_SUM)) :
               "(field disabled)",
               payload_bits(layout, frame, 0, `MT_CNUM_W), payload_bits(layout, frame, `MT_CNUM_W, `MT_REC_COUNT_W),
               frame[layout.field_start[`MT_FIELD_PAYLOAD]+18], frame[layout.field_start[`MT_FIELD_PAYLOAD]+19],
               frame[layout.field_start[`MT_FIELD_PAYLOAD]+20], frame_map(layout, frame),
               record_width(payload_bits(layout, frame, `MT_CNUM_W, `MT_REC_COUNT_W)),
               (payload_set_from(layout, frame, record_width(payload_bits(layout, frame, `MT_CNUM_W, `MT_REC_COUNT_W))) < 0) ?
               "all zero" : "not zero");
    endfunction

    // Training frame: TRAIN_WORD below OUT_LINKS, IDLE_WORD above
    function void check_training(longint at, mt_tb_config layout, bit [FRAME_BITS-1:0] frame);
      bit [31:0] word;
      for (int k = 0; k < MAX_LINKS; k++) begin
        word = (k < layout.out_links) ? layout.train_word : layout.idle_word;
        if (frame[32*k+:32] != word) begin
          tb_log.error($sformatf("training frame at cycle %0d, link %0d: %08h, the specification gives %08h", at, k,
                                 frame[32*k+:32], word));
          return;
        end
      end
      auto_trainings++;
    endfunction

    function void check_auto_frame(longint at, mt_tb_config layout, int limit, bit [FRAME_BITS-1:0] frame);
      int        mode_seen;
      int        flags;
      int        crossing;
      int        count;
      int        set_bit;
      bit        is_record;
      bit [47:0] map;
      bit [47:0] mask;
      bit [47:0] care;
      int        low;
      int        high;
      string     where;

      if (auto_train.exists(at)) begin
        auto_train.delete(at);
        check_training(at, layout, frame);
        return;
      end
      if (layout.mode != `MT_MODE_AUTO && layout.mode != `MT_MODE_AUTO_B) return;
      crossing  = u_source.crossing_at(at - L);
      where     = $sformatf("frame at cycle %0d (crossing %0d, mode %0d, AUTO_MAX_CELLS %0d)", at, crossing, layout.mode,
                            limit);
      mode_seen = layout.field_value(frame, `MT_FIELD_MODE);
      flags     = layout.field_value(frame, `MT_FIELD_FLAGS);
      is_record = mode_seen == `MT_FRAME_MODE_RECORD;
      auto_frames++;
      if (!is_record && mode_seen != latent_code(layout.mode)) begin
        tb_log.error($sformatf("%s: mode field %0d, neither %0d nor %0d", where, mode_seen, `MT_FRAME_MODE_RECORD,
                               latent_code(layout.mode)));
        return;
      end

      // Every threshold is above zero, so a zero module sum selects no cell
      if (flags[`MT_FLAG_ZERO_SUM] && !is_record)
        tb_log.error($sformatf("%s: zero-sum flag set, but latents sent", where));
      if (flags[`MT_FLAG_ZERO_SUM] && layout.field_enable[`MT_FIELD_SUM] && layout.field_value(frame, `MT_FIELD_SUM) != 0)
        tb_log.error($sformatf("%s: zero-sum flag set, module sum code %02h", where,
                               layout.field_value(frame, `MT_FIELD_SUM)));
      // Nothing is queued or discarded in these tests, and no upset is injected
      if (flags[`MT_FLAG_TRUNC]) tb_log.error($sformatf("%s: truncation flag set", where));
      if (auto_link_error.exists(at)) begin
        if (!flags[`MT_FLAG_LINK]) tb_log.error($sformatf("%s: a link is lost, but the link error flag is clear", where));
        auto_link_error.delete(at);
      end

      if (is_record) begin
        count = payload_bits(layout, frame, `MT_CNUM_W, `MT_REC_COUNT_W);
        map   = frame_map(layout, frame);
        if (crossing >= 0 && payload_bits(layout, frame, 0, `MT_CNUM_W) != crossing)
          tb_log.error($sformatf("%s: record of crossing %0d", where, payload_bits(layout, frame, 0, `MT_CNUM_W)));
        if ($countones(map) != count)
          tb_log.error($sformatf("%s: record count %0d, %0d cells in its map", where, count, $countones(map)));
        if (count > limit) tb_log.error($sformatf("%s: record of %0d cells sent", where, count));
        if (frame[layout.field_start[`MT_FIELD_PAYLOAD]+18])
          tb_log.error($sformatf("%s: the record's own truncation bit is set", where));
        if (frame[layout.field_start[`MT_FIELD_PAYLOAD]+19] != flags[`MT_FLAG_LINK] ||
            frame[layout.field_start[`MT_FIELD_PAYLOAD]+20] != flags[`MT_FLAG_STROBE])
          tb_log.error($sformatf("%s: record error bits %0d%0d, frame flags %01h", where,
                                 frame[layout.field_start[`MT_FIELD_PAYLOAD]+19],
                                 frame[layout.field_start[`MT_FIELD_PAYLOAD]+20], flags));
        set_bit = payload_set_from(layout, frame, record_width(count));
        if (set_bit >= 0)
          tb_log.error($sformatf("%s: payload bit %0d set past a record of %0d bits", where, set_bit,
                                 record_width(count)));
        if (layout.field_enable[`MT_FIELD_POINTER] && layout.field_value(frame, `MT_FIELD_POINTER) != 0)
          tb_log.error($sformatf("%s: record pointer %0d in a record frame", where,
                                 layout.field_value(frame, `MT_FIELD_POINTER)));
        if (flags[`MT_FLAG_ZERO_SUM]) begin
          if (count != 0) tb_log.error($sformatf("%s: zero module sum, record of %0d cells", where, count));
          zero_records++;
          if (frames_shown < 2) begin
            show_record_frame("empty record of a zero module sum", at, layout, frame);
            frames_shown++;
          end
        end
        if (codes_known.exists(at)) begin
          codes_known.delete(at);
          if (count != `MT_CELLS) begin
            tb_log.error($sformatf("%s: every cell at its maximum code, record of %0d cells", where, count));
          end else begin
            for (int i = 0; i < `MT_CELLS; i++)
              if (payload_bits(layout, frame, record_width(i), `MT_ECODE_W) != known_codes[i])
                tb_log.error($sformatf("%s: cell %0d has code %02h, the specification gives %02h", where, i,
                                       payload_bits(layout, frame, record_width(i), `MT_ECODE_W), known_codes[i]));
            full_records++;
            if (full_records == 1) show_record_frame("record of all 48 cells", at, layout, frame);
          end
        end
        auto_records++;
      end else begin
        set_bit = payload_set_from(layout, frame, `MT_LATENTS * layout.latent_width);
        if (set_bit >= 0)
          tb_log.error($sformatf("%s: payload bit %0d set past the latents", where, set_bit));
        if (layout.field_enable[`MT_FIELD_POINTER] && layout.field_value(frame, `MT_FIELD_POINTER) != `MT_POINTER_NONE)
          tb_log.error($sformatf("%s: record pointer %0d in a latents frame", where,
                                 layout.field_value(frame, `MT_FIELD_POINTER)));
        if (codes_known.exists(at)) begin
          codes_known.delete(at);
          tb_log.error($sformatf("%s: every cell at its maximum code, but latents sent", where));
        end
        auto_latents++;
      end

      // Crossings whose selected cells the test chose. Cells outside care
      // may be selected or not.
      if (known_mask.exists(at)) begin
        mask = known_mask[at];
        care = known_care[at];
        known_mask.delete(at);
        known_care.delete(at);
        low  = $countones(mask & care);
        high = low + $countones(~care);
        if (is_record && low > limit)
          tb_log.error($sformatf("%s: %0d cells or more selected, but a record sent", where, low));
        if (!is_record && high <= limit)
          tb_log.error($sformatf("%s: %0d cells or fewer selected, but latents sent", where, high));
        if (is_record && (map & care) != (mask & care))
          tb_log.error($sformatf("%s: record map %012h, the cells selected are %012h (of %012h)", where, map & care,
                                 mask & care, care));
        if (care == '1) begin
          if (is_record) known_records[low]++;
          else known_latents[low]++;
        end
      end

      if (at >= share_from && at < share_until) begin
        if (is_record) share_records++;
        else share_latents++;
      end
    endfunction

    task watch_auto();
      bit [FRAME_BITS-1:0] frame;
      forever begin
        @(negedge clk);
        if (m_link_strobe !== 1'b1 || (cycle >= reset_from && cycle <= reset_to + 1)) continue;
        while (auto_from.size() > 1 && auto_from[1] <= cycle) begin
          void'(auto_from.pop_front());
          void'(auto_layout.pop_front());
          void'(auto_limit_of.pop_front());
        end
        if (auto_from.size() == 0 || auto_from[0] > cycle) continue;
        frame = '0;
        frame[MAX_LINKS*32-1:0] = m_link_data;
        check_auto_frame(cycle, auto_layout[0], auto_limit_of[0], frame);
      end
    endtask

    // Commit the shadow, already written, with its limit. The frames from the
    // target on are watched under the new table. An output link reset on the
    // target crossing is sent when asked, and its training frames planned.
    task commit_auto(mt_tb_config next, int limit, int ahead = 300, bit reset_on_target = 1'b0);
      longint target_period;
      longint switch_at;
      shadow.copy_from(next);
      shadow_limit = limit;
      commit(ahead, target_period);
      switch_at = u_source.phase0_of(target_period) + L;
      plan_auto(switch_at, next, limit);
      if (reset_on_target) plan_training_auto(target_period, next.train_count);
      if (sum_from >= 0 && sum_until > switch_at) sum_until = switch_at;
      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      active_limit = limit;
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      read_regs(`MT_REG_AUTO_MAX_CELLS, 1);
    endtask

    task bring_up_auto_with(mt_tb_config next, int limit);
      power_up();
      read_regs(`MT_REG_ID, 5);
      write_settings(next);
      write_datapath(next);
      write_block(next, `MT_REG_THRESH_BASE, `MT_REG_THRESH_BASE + 2 * `MT_CELLS - 1);
      write_limit(limit);
      shadow.copy_from(next);
      shadow_limit = limit;
      read_back(3);
      if (WITH_DUT != 0 && !auto_watched) begin
        auto_watched = 1'b1;
        fork
          watch_auto();
        join_none
      end
      commit_auto(next, limit);
      expect_committed("bring-up in an automatic mode");
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    // Output link reset on a period: its frame and the next count - 1 are training frames
    function void plan_training_auto(longint period, int count);
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      for (int i = 0; i < count; i++) auto_train[u_source.phase0_of(period + i) + L] = 1'b1;
    endfunction

    // Cells of usable links, less the links in skip
    function void usable_cells(ref int cells [$], input bit [11:0] skip = '0);
      cells.delete();
      for (int i = 0; i < `MT_CELLS; i++)
        if (active.link_enable[i/`MT_CELLS_PER_LINK] && !skip[i/`MT_CELLS_PER_LINK]) cells.push_back(i);
    endfunction

    function bit [47:0] draw_mask(int count, bit [11:0] skip = '0);
      int        cells [$];
      int        pick;
      bit [47:0] mask;
      usable_cells(cells, skip);
      if (count > cells.size()) $fatal(1, "%0d cells asked for, %0d usable", count, cells.size());
      mask = '0;
      repeat (count) begin
        pick = rng.range(0, cells.size() - 1);
        mask[cells[pick]] = 1'b1;
        cells.delete(pick);
      end
      return mask;
    endfunction

    // The cells of mask meet their thresholds in `count` periods from first
    // on and every other cell misses its own. The cell source then draws no
    // Poisson count: its mean is far above the cells it may choose from, so
    // it takes all of them.
    function void plan_selected(longint first, int count, bit [47:0] mask, bit [47:0] care = '1);
      u_source.cells.plan_load(first, active, real'(record_width($countones(mask))), mask);
      for (longint n = first; n < first + count; n++) begin
        known_mask[u_source.phase0_of(n) + L] = mask;
        known_care[u_source.phase0_of(n) + L] = care;
      end
    endfunction

    // Poisson occupancy of the given mean on the usable links
    function void set_occupancy(real mean);
      u_source.cells.set_boundaries(active);
      u_source.cells.occupancy = mean;
      u_source.cells.kind = CELLS_OCCUPANCY;
    endfunction

    function void clear_known();
      foreach (known_records[k]) known_records[k] = 0;
      foreach (known_latents[k]) known_latents[k] = 0;
    endfunction

    function void report_auto(string what);
      if (WITH_DUT == 0) return;
      $display("%s: %0d frames of the automatic modes checked, %0d records (%0d of a zero module sum), %0d latents, %0d training frames",
               what, auto_frames, auto_records, zero_records, auto_latents, auto_trainings);
      if (auto_records == 0 || auto_latents == 0)
        tb_log.error($sformatf("%s: %0d record and %0d latents frames, both kinds are needed", what, auto_records,
                               auto_latents));
      if (auto_train.size() != 0)
        tb_log.error($sformatf("%s: %0d planned training frames never seen", what, auto_train.size()));
      if (known_mask.size() != 0 || auto_link_error.size() != 0 || codes_known.size() != 0)
        tb_log.error($sformatf("%s: %0d planned frame checks never met their frame", what,
                               known_mask.size() + auto_link_error.size() + codes_known.size()));
    endfunction

    // Tests

    // 20,000 crossings in one automatic mode. The occupancy is drawn in parts
    // of 500 crossings: Poisson means well below the limit in about half of
    // them and well above it in the other half, and showers, random codes,
    // pedestals, codes at the maximum, zero cells or a mean at the limit in
    // the rest.
    task run_auto_long(int mode);
      mt_tb_config         next;
      int                  limit;
      int                  most;
      int                  kinds [$];
      longint              first;
      int                  parts;
      cell_kind_e          mixed [5] = '{CELLS_SHOWER, CELLS_RANDOM, CELLS_PEDESTAL, CELLS_MAX, CELLS_ZERO};
      u_source.bc0_at_wrap = 1'b1;
      // a smaller limit where the build's links hold no record of 12 cells beside the tag
      most = largest_limit(`MT_CNUM_W);
      limit = (most >= 28) ? rng.range(12, 28) : rng.range((most + 1) / 2, most);
      next = draw_config_auto(mode, limit, FIELD_TAG, 1'b0);
      bring_up_auto_with(next, limit);
      parts = 40;
      for (int i = 0; i < parts; i++) kinds.insert(rng.range(0, kinds.size()), (i < 5) ? 2 : i % 2);
      wait_periods(10);

      first = u_source.period_next() + 2;
      share_from = u_source.phase0_of(first) + L;
      share_until = u_source.phase0_of(first + 500 * parts) + L;
      latency_reset();
      latency_from = share_from;
      expected_shares(active, first, 500 * parts);
      foreach (kinds[i]) begin
        case (kinds[i])
          0: set_occupancy(limit * real'(rng.range(15, 60)) / 100.0);
          1: set_occupancy(limit * real'(rng.range(160, 260)) / 100.0);
          default: begin
            if (rng.chance(20)) set_occupancy(limit + 0.5);
            else u_source.cells.kind = mixed[rng.range(0, 4)];
          end
        endcase
        wait_cycle(u_source.phase0_of(first + 500 * (i + 1)) - 3 * SLOT);
      end
      wait_cycle(share_until + SLOT);
      report_latency($sformatf("over %0d crossings in mode %0d", 500 * parts, mode));
      if (WITH_DUT != 0 && latency_count < 500 * parts)
        tb_log.error($sformatf("latency measured on %0d frames, fewer than %0d", latency_count, 500 * parts));

      if (WITH_DUT != 0) begin
        $display("mode %0d, AUTO_MAX_CELLS %0d, P %0d, LATENT_WIDTH %0d: block frames checked: %0d records (share %0.3f), %0d latents (share %0.3f)",
                 mode, limit, active.payload_cap, active.latent_width, share_records,
                 real'(share_records) / (share_records + share_latents), share_latents,
                 real'(share_latents) / (share_records + share_latents));
        if (share_records + share_latents < 500 * parts)
          tb_log.error($sformatf("%0d frames counted, fewer than %0d", share_records + share_latents, 500 * parts));
        if (3 * share_records < share_records + share_latents || 3 * share_latents < share_records + share_latents)
          tb_log.error($sformatf("record share %0d and latents share %0d of %0d frames, each must be a third or more",
                                 share_records, share_latents, share_records + share_latents));
      end
      report_auto($sformatf("auto mode %0d", mode));
      read_back(2);
    endtask

    // Shares of the model's frames, read from the expected file before the
    // scoreboard takes them
    task expected_shares(mt_tb_config layout, longint first, int count);
      bit [FRAME_BITS-1:0] frame;
      int                  records;
      int                  latents;
      int                  code;
      if (WITH_DUT == 0) return;
      records = 0;
      latents = 0;
      for (longint n = first; n < first + count; n++) begin
        if (!tb_log.expected_at(u_source.phase0_of(n) + L, frame)) continue;
        code = layout.field_value(frame, `MT_FIELD_MODE);
        if (code == `MT_FRAME_MODE_RECORD) records++;
        else if (code == latent_code(layout.mode)) latents++;
      end
      $display("mode %0d: expected frames: %0d records (share %0.3f), %0d latents (share %0.3f) of %0d crossings",
               layout.mode, records, real'(records) / count, latents, real'(latents) / count, count);
      if (3 * records < count || 3 * latents < count)
        tb_log.error($sformatf("expected frames: record share %0d and latents share %0d of %0d, each must be a third or more",
                               records, latents, count));
    endtask

    task test_auto_long();
      run_auto_long(`MT_MODE_AUTO);
    endtask

    task test_auto_b_long();
      run_auto_long(`MT_MODE_AUTO_B);
    endtask

    // Occupancy exactly one below, at and one above the limit, at limit 0 and
    // at the largest limit the build carries, each in mode 6 and mode 7. Every
    // occupancy runs twice with its own cells. The latents of mode 7 come
    // from mode 6's weight bytes read as nibbles.
    task test_auto_boundary();
      mt_tb_config next;
      int          limits [2];
      int          modes [4];
      int          steps [4];
      int          counts [$];
      int          order [$];
      longint      first;
      int          length;
      limits = '{0, largest_limit()};
      modes  = '{`MT_MODE_AUTO, `MT_MODE_AUTO_B, `MT_MODE_AUTO_B, `MT_MODE_AUTO};
      steps  = '{limits[0], limits[0], limits[1], limits[1]};
      length = 10;
      next = draw_config_auto(modes[0], steps[0], '0, 1'b1);
      bring_up_auto_with(next, steps[0]);
      foreach (modes[s]) begin
        if (s > 0) begin
          next.copy_from(shadow);
          if (!auto_table(next, modes[s], steps[s], '0))
            $fatal(1, "no table for mode %0d at AUTO_MAX_CELLS %0d fits %0d links", modes[s], steps[s], MAX_LINKS);
          write_settings(next);
          if (steps[s] != shadow_limit) write_limit(steps[s]);
          commit_auto(next, steps[s]);
          expect_committed($sformatf("mode %0d at AUTO_MAX_CELLS %0d", modes[s], steps[s]));
        end
        counts.delete();
        for (int k = steps[s] - 1; k <= steps[s] + 1; k++) if (k >= 0 && k <= `MT_CELLS) counts.push_back(k);
        order.delete();
        repeat (2) foreach (counts[i]) order.insert(rng.range(0, order.size()), counts[i]);
        clear_known();
        first = u_source.period_next() + 3;
        foreach (order[i]) plan_selected(first + length * i, length, draw_mask(order[i]));
        wait_cycle(u_source.phase0_of(first + length * order.size()) + L + SLOT);
        u_source.cells.kind = CELLS_SHOWER;
        if (WITH_DUT != 0) begin
          foreach (counts[i]) begin
            $display("mode %0d, AUTO_MAX_CELLS %0d, %0d cells selected: %0d record and %0d latents frames", modes[s],
                     steps[s], counts[i], known_records[counts[i]], known_latents[counts[i]]);
            if (known_records[counts[i]] + known_latents[counts[i]] < 2 * length - 2)
              tb_log.error($sformatf("mode %0d, AUTO_MAX_CELLS %0d: only %0d frames with %0d cells selected", modes[s],
                                     steps[s], known_records[counts[i]] + known_latents[counts[i]], counts[i]));
          end
        end
        wait_periods(10);
      end
      report_auto("auto_boundary");
    endtask

    // Each check rule of the automatic modes broken alone, committed and
    // refused, while the frames stay in the table of bring-up. That table has
    // P below 404 and room for the latents at LATENT_WIDTH 9 above the
    // longest record, so that each rule can be broken without another.
    task refuse(mt_tb_config bad, int limit, bit [7:0] check, string what);
      shadow.copy_from(bad);
      shadow_limit = limit;
      read_expect(`MT_REG_CHECK_STATUS, check, what);
      commit_and_wait(1'b0, 300);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, what);
    endtask

    task test_auto_refused();
      mt_tb_config good;
      mt_tb_config bad;
      int          limit;
      int          other;
      int          over;
      bit [7:0]    check;
      limit = rng.range(2, 8);
      good = draw_config_auto(`MT_MODE_AUTO, limit, '0, 1'b0, `MT_LW_MAX);
      bring_up_auto_with(good, limit);
      set_occupancy(limit + 0.5);
      bad = new();
      other = `MT_MODE_AUTO_B;

      // mode, flags and payload fields each disabled
      foreach (good.field_enable[k]) begin
        if (k != `MT_FIELD_MODE && k != `MT_FIELD_FLAGS && k != `MT_FIELD_PAYLOAD) continue;
        bad.copy_from(good);
        bad.mode = other;
        bad.field_enable[k] = 1'b0;
        write_block(bad, `MT_REG_FIELD_BASE + 2 * k, `MT_REG_FIELD_BASE + 2 * k + 1);
        write_reg(`MT_REG_MODE, 8'(bad.mode));
        refuse(bad, limit, 8'h01 << `MT_CHECK_PAYLOAD, $sformatf("mode %0d with field %0d disabled", bad.mode, k));
        write_block(good, `MT_REG_FIELD_BASE + 2 * k, `MT_REG_FIELD_BASE + 2 * k + 1);
        other = (other == `MT_MODE_AUTO) ? `MT_MODE_AUTO_B : `MT_MODE_AUTO;
      end

      // P below 16 x LW, still at or above the longest record
      bad.copy_from(good);
      bad.mode = other;
      bad.payload_cap = rng.range(record_width(limit), `MT_LATENTS * good.latent_width - 1);
      write_block(bad, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
      write_reg(`MT_REG_MODE, 8'(bad.mode));
      refuse(bad, limit, 8'h01 << `MT_CHECK_PAYLOAD, $sformatf("mode %0d with P %0d below 16 x %0d", bad.mode,
                                                               bad.payload_cap, good.latent_width));
      write_block(good, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
      other = (other == `MT_MODE_AUTO) ? `MT_MODE_AUTO_B : `MT_MODE_AUTO;

      // a limit whose record P cannot hold
      bad.copy_from(good);
      bad.mode = other;
      write_reg(`MT_REG_MODE, 8'(bad.mode));
      over = rng.range((good.payload_cap - `MT_REC_EMPTY_W) / `MT_ECODE_W + 1, `MT_CELLS);
      write_limit(over);
      refuse(bad, over, 8'h01 << `MT_CHECK_PAYLOAD, $sformatf("mode %0d with P %0d below a record of %0d cells",
                                                              bad.mode, good.payload_cap, over));

      // every limit above 48; P below the record as well, unless P reaches it
      for (int value = `MT_CELLS + 1; value < (1 << `MT_AUTO_MAX_W); value++) begin
        bad.mode = (value % 2 == 0) ? `MT_MODE_AUTO : `MT_MODE_AUTO_B;
        write_reg(`MT_REG_MODE, 8'(bad.mode));
        write_limit(value);
        check = 8'h01 << `MT_CHECK_SETTING;
        if (record_width(value) > good.payload_cap) check |= 8'h01 << `MT_CHECK_PAYLOAD;
        refuse(bad, value, check, $sformatf("mode %0d with AUTO_MAX_CELLS %0d", bad.mode, value));
      end

      // modes 0 to 5 do not check the limit
      bad.mode = rng.chance(50) ? `MT_MODE_ENCODER : `MT_MODE_ENCODER_B;
      write_reg(`MT_REG_MODE, 8'(bad.mode));
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, 8'h00, $sformatf("mode %0d with AUTO_MAX_CELLS 63", bad.mode));

      // valid again: a new limit and header, committed
      good.header = rng.next();
      write_reg(`MT_REG_MODE, 8'(good.mode));
      write_reg(`MT_REG_HEADER, good.header);
      limit = rng.range(0, (good.payload_cap - `MT_REC_EMPTY_W) / `MT_ECODE_W);
      write_limit(limit);
      read_expect(`MT_REG_CHECK_STATUS, 8'h00, "valid table");
      commit_auto(good, limit);
      expect_committed("valid table");
      set_occupancy(limit + 0.5);
      wait_periods(60);
      report_auto("auto_refused");
    endtask

    // A link lost mid-run in mode 7: zero words, then random words. The test
    // picks the selected cells of the eleven other links on every crossing.
    // While the link sends zero words its cells are zero and every frame has
    // the link error flag. Elsewhere its four cells may be delivered at any
    // time, so they are left out of the check.
    task test_auto_link_loss();
      mt_tb_config next;
      int          limit;
      int          links [$];
      int          dead;
      bit [11:0]   skip;
      bit [47:0]   loose;
      longint      first;
      longint      dead_from;
      longint      dead_until;
      longint      random_from;
      longint      random_until;
      longint      last;
      int          count;
      limit = rng.range(6, 20);
      next = draw_config_auto(`MT_MODE_AUTO_B, limit, '0, 1'b0);
      next.lock_n = rng.range(5, 7);
      bring_up_auto_with(next, limit);
      for (int j = 0; j < `MT_IN_LINKS; j++) if (active.link_enable[j]) links.push_back(j);
      dead = links[rng.range(0, links.size() - 1)];
      skip = '0;
      skip[dead] = 1'b1;
      loose = '1;
      loose[`MT_CELLS_PER_LINK*dead+:`MT_CELLS_PER_LINK] = '0;

      first        = u_source.period_next() + 3;
      dead_from    = first + 40;
      dead_until   = dead_from + 100;
      random_from  = dead_until + 60;
      random_until = random_from + 80;
      last         = random_until + 60;
      for (longint n = first; n < last; n += 8) begin
        count = rng.range((limit > 3) ? limit - 3 : 0, limit + 3);
        plan_selected(n, 8, draw_mask(count, skip), (n >= dead_from + 2 && n + 8 <= dead_until) ? '1 : loose);
      end
      for (longint n = dead_from + 1; n < dead_until; n++) auto_link_error[u_source.phase0_of(n) + L] = 1'b1;

      wait_cycle(u_source.phase0_of(dead_from) - 10);
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_cycle(u_source.phase0_of(dead_from + 60));
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      wait_cycle(u_source.phase0_of(dead_until) - 10);
      u_source.link_state[dead] = LINK_ALIVE;
      wait_cycle(u_source.phase0_of(dead_until + 40));
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      wait_cycle(u_source.phase0_of(random_from) - 10);
      u_source.link_state[dead] = LINK_DEAD_RANDOM;
      wait_cycle(u_source.phase0_of(random_until) - 10);
      u_source.link_state[dead] = LINK_ALIVE;
      wait_cycle(u_source.phase0_of(last) + L + SLOT);
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(10);
      $display("auto_link_loss: link %0d sends zero words in periods %0d to %0d, random words in %0d to %0d", dead,
               dead_from, dead_until - 1, random_from, random_until - 1);
      report_auto("auto_link_loss");
    endtask

    // A module sum of zero: the empty record, with the zero-sum flag, at the
    // limit (0, mode 6) and below it (mode 7)
    task test_auto_zero_sum();
      mt_tb_config next;
      int          limit;
      next = draw_config_auto(`MT_MODE_AUTO, 0, FIELD_SUM | FIELD_TAG, 1'b0);
      bring_up_auto_with(next, 0);
      set_occupancy(0.7);
      wait_periods(30);
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(60);
      if (WITH_DUT != 0 && zero_records == 0) tb_log.error("auto_zero_sum: no empty record at AUTO_MAX_CELLS 0");
      $display("auto_zero_sum: %0d empty records of a zero module sum at AUTO_MAX_CELLS 0", zero_records);

      limit = rng.range(1, 20);
      next.copy_from(shadow);
      if (!auto_table(next, `MT_MODE_AUTO_B, limit, FIELD_SUM | FIELD_TAG))
        $fatal(1, "no mode-7 table at AUTO_MAX_CELLS %0d fits %0d links", limit, MAX_LINKS);
      next.draw_weights_b(rng);
      write_settings(next);
      write_weights(next);
      write_limit(limit);
      set_occupancy(limit + 0.5);
      commit_auto(next, limit);
      expect_committed("mode 7");
      wait_periods(30);
      frames_shown = 0;
      count_zero_from = zero_records;
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(60);
      if (WITH_DUT != 0 && zero_records == count_zero_from)
        tb_log.error($sformatf("auto_zero_sum: no empty record at AUTO_MAX_CELLS %0d", limit));
      $display("auto_zero_sum: %0d empty records of a zero module sum at AUTO_MAX_CELLS %0d",
               zero_records - count_zero_from, limit);
      u_source.cells.kind = CELLS_PEDESTAL;
      wait_periods(30);
      report_auto("auto_zero_sum");
    endtask

    // 7-bit energy code
    function int energy_code(longint energy);
      int lead;
      if (energy < 8) return int'(energy);
      lead = 0;
      for (int b = 0; b < 40; b++) if (energy[b]) lead = b;
      if (lead - 2 > 15) return 8'h7F;
      return ((lead - 2) << 3) | int'((energy >> (lead - 3)) - 8);
    endfunction

    // Every cell at the maximum code: latents in mode 6 below a limit of 48,
    // with the module sum worked out by the test, then the record of all 48
    // cells in mode 7 at the limit 48, each code worked out by the test
    task test_auto_max_code();
      mt_tb_config next;
      int          limit;
      longint      sum;
      longint      first;
      limit = rng.range(1, largest_limit(`MT_SCODE_W) - 1);
      next = draw_config_auto(`MT_MODE_AUTO, limit, FIELD_SUM, 1'b1);
      bring_up_auto_with(next, limit);
      sum = 0;
      for (int i = 0; i < `MT_CELLS; i++) sum += 240 * active.gain[i];
      sum_code_expected = sum_code(sum);
      u_source.cells.kind = CELLS_MAX;
      first = u_source.period_next() + 3;
      for (longint n = first; n < first + 100; n++) known_mask[u_source.phase0_of(n) + L] = '1;
      for (longint n = first; n < first + 100; n++) known_care[u_source.phase0_of(n) + L] = '1;
      sum_from  = u_source.phase0_of(first) + L;
      sum_until = u_source.phase0_of(first + 100) + L;
      wait_cycle(sum_until + SLOT);
      if (WITH_DUT != 0 && sum_frames == 0) tb_log.error("auto_max_code: no frame with the module sum checked");
      if (WITH_DUT != 0 && known_latents[`MT_CELLS] == 0) tb_log.error("auto_max_code: no latents frame checked");
      $display("auto_max_code: mode 6, AUTO_MAX_CELLS %0d: %0d latents frames with 48 cells selected, %0d module sums",
               limit, known_latents[`MT_CELLS], sum_frames);
      u_source.cells.kind = CELLS_SHOWER;

      if (largest_limit() < `MT_CELLS) begin
        $display("auto_max_code: a record of 48 cells does not fit %0d links", MAX_LINKS);
      end else begin
        next.copy_from(shadow);
        if (!auto_table(next, `MT_MODE_AUTO_B, `MT_CELLS, '0))
          $fatal(1, "no mode-7 table at AUTO_MAX_CELLS 48 fits %0d links", MAX_LINKS);
        write_settings(next);
        write_limit(`MT_CELLS);
        commit_auto(next, `MT_CELLS);
        expect_committed("mode 7 at AUTO_MAX_CELLS 48");
        foreach (known_codes[i]) known_codes[i] = 7'(energy_code(240 * active.gain[i]));
        u_source.cells.kind = CELLS_MAX;
        first = u_source.period_next() + 3;
        for (longint n = first; n < first + 60; n++) codes_known[u_source.phase0_of(n) + L] = 1'b1;
        wait_cycle(u_source.phase0_of(first + 60) + L + SLOT);
        if (WITH_DUT != 0 && full_records == 0) tb_log.error("auto_max_code: no record of 48 cells checked");
        $display("auto_max_code: mode 7, AUTO_MAX_CELLS 48: %0d records of all 48 cells checked code by code",
                 full_records);
        u_source.cells.kind = CELLS_SHOWER;
        wait_periods(20);
      end
      report_auto("auto_max_code");
    endtask

    // Two crossing resets off the wrap in mode 6, and a commit of a new limit
    // that a third one delays. Around the delayed target the occupancy lies
    // above the old limit and at or below the new one, so the frames show
    // the crossing from which the new limit holds.
    task test_auto_crossing_reset();
      mt_tb_config next;
      int          limit;
      int          wider;
      int          target;
      longint      reset_period;
      longint      target_period;
      u_source.bc0_at_wrap = 1'b1;
      limit = rng.range(6, 14);
      wider = limit + rng.range(2, 6);
      next = draw_config_auto(`MT_MODE_AUTO, wider, FIELD_TAG, 1'b0);
      bring_up_auto_with(next, limit);
      set_occupancy(limit + 0.5);
      wait_periods(30);
      u_source.fcmd_plan[u_source.period_next()+2+rng.range(0, 20)] = `MT_FCMD_CROSSING_RESET;
      wait_periods(60);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);
      u_source.cells.kind = CELLS_RANDOM;
      u_source.fcmd_plan[u_source.period_next()+2+rng.range(0, 20)] = `MT_FCMD_CROSSING_RESET;
      wait_periods(40);
      set_occupancy(limit + 0.5);
      wait_periods(20);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);

      // the reset jumps over the armed target, which then comes `target`
      // crossings after it
      write_limit(wider);
      shadow_limit = wider;
      target = (u_source.crossing_next() + 400) % CROSSINGS;
      arm(target);
      reset_period = u_source.period_next() + 20;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_CROSSING_RESET;
      target_period = reset_period + target;
      plan_auto(u_source.phase0_of(target_period) + L, shadow, wider);
      clear_known();
      for (longint n = target_period - 8; n < target_period + 8; n += 4) plan_selected(n, 4, draw_mask(limit + 1));
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_cycle(u_source.phase0_of(target_period + 8) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      active_limit = wider;
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);
      if (WITH_DUT != 0 && (known_latents[limit+1] != 8 || known_records[limit+1] != 8))
        tb_log.error($sformatf("auto_crossing_reset: %0d latents frames before the target and %0d records from it, not 8 and 8",
                               known_latents[limit+1], known_records[limit+1]));
      $display("auto_crossing_reset: %0d cells selected: %0d latents frames before the delayed target, %0d records from it",
               limit + 1, known_latents[limit+1], known_records[limit+1]);
      set_occupancy(wider + 0.5);
      wait_periods(30);
      report_auto("auto_crossing_reset");
    endtask

    // Output link resets in mode 7: training frames, a second reset during
    // training, a commit with a reset on its target crossing, and TRAIN_COUNT 0.
    // A training frame in an automatic mode discards nothing and owes no
    // flag, so no frame after it has the truncation flag.
    task test_auto_out_link_reset();
      mt_tb_config next;
      int          limit;
      longint      period;
      int          again;
      int          most;
      limit = rng.range(4, 20);
      next = draw_config_auto(`MT_MODE_AUTO_B, limit, FIELD_TAG, 1'b0);
      next.train_count = rng.range(2, 8);
      bring_up_auto_with(next, limit);
      set_occupancy(limit + 0.5);
      wait_periods(20);
      plan_training_auto(u_source.period_next() + 3, active.train_count);
      wait_periods(40);

      // a second reset during training restarts the count
      period = u_source.period_next() + 3;
      again = rng.range(1, active.train_count - 1);
      plan_training_auto(period, again);
      plan_training_auto(period + again, active.train_count);
      wait_periods(40);

      // new training settings and limit, with a reset on the target crossing
      next.copy_from(shadow);
      next.train_word = rng.next();
      next.train_count = rng.range(2, 12);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      write_block(next, `MT_REG_TRAIN_WORD, `MT_REG_TRAIN_WORD + 3);

      // The table stays, so the new limit must leave the longest record
      // within its P, or the check rejects the commit.
      most = (next.payload_cap - `MT_REC_EMPTY_W) / `MT_ECODE_W;
      limit = rng.range(4, (most < 20) ? most : 20);
      write_limit(limit);
      commit_auto(next, limit, 300, 1'b1);
      expect_committed("training settings");
      set_occupancy(limit + 0.5);
      wait_periods(30);

      // no training frame with TRAIN_COUNT 0
      next.train_count = 0;
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      commit_auto(next, limit);
      plan_training_auto(u_source.period_next() + 3, 0);
      wait_periods(30);
      read_regs(`MT_REG_TRAIN_COUNT, 1);
      if (WITH_DUT != 0 && auto_trainings == 0) tb_log.error("auto_out_link_reset: no training frame checked");
      report_auto("auto_out_link_reset");
    endtask

    task run_auto_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "auto_long":           test_auto_long();
        "auto_b_long":         test_auto_b_long();
        "auto_boundary":       test_auto_boundary();
        "auto_refused":        test_auto_refused();
        "auto_link_loss":      test_auto_link_loss();
        "auto_zero_sum":       test_auto_zero_sum();
        "auto_max_code":       test_auto_max_code();
        "auto_crossing_reset": test_auto_crossing_reset();
        "auto_out_link_reset": test_auto_out_link_reset();
        default:               found = 1'b0;
      endcase
    endtask
