// Automatic modes: mode changes, the limit under traffic and record upsets, included inside mt_conc_tests

    // Occupancy planned crossing by crossing. Every link is enabled and the
    // gains and thresholds stay at reset (1.0 and 4095), so every cell can
    // both meet and miss its threshold, and a selected cell's energy code in
    // a record is its own charge code.
    mt_tb_config        planned_layout;
    longint             planned_period;
    bit [`MT_CELLS-1:0] planned_cells [longint];
    int                 planned_mode [longint];
    int                 planned_limit [longint];

    function void plan_occupancy(bit [`MT_CELLS-1:0] cells, int mode, int limit);
      if (planned_period <= u_source.period_next() + 1)
        $fatal(1, "occupancy of period %0d planned after it started", planned_period);
      planned_cells[planned_period] = cells;
      planned_mode[planned_period] = mode;
      planned_limit[planned_period] = limit;
      u_source.cells.plan_load(planned_period, planned_layout, (cells == '0) ? `MT_REC_EMPTY_W : RECORD_FULL_W, cells);
      planned_period++;
    endfunction

    // Next to the limit most of the time: one below it, at it or one above it
    function int occupancy_near(int limit);
      int count;
      case (rng.range(0, 9))
        0, 1, 2: count = limit - 1;
        3, 4, 5: count = limit;
        6, 7, 8: count = limit + 1;
        default: count = rng.range(0, `MT_CELLS);
      endcase
      if (count < 0) count = 0;
      if (count > `MT_CELLS) count = `MT_CELLS;
      return count;
    endfunction

    // Room for the payload beside the mode and error flags fields and the kept ones
    function int auto_room(bit [`MT_FIELDS-1:0] keep);
      mt_tb_config sizes;
      int          room;
      sizes = new();
      room = 32 * MAX_LINKS;
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
        if (keep[k] || k == `MT_FIELD_MODE || k == `MT_FIELD_FLAGS) room -= sizes.field_width(k);
      return room;
    endfunction

    function int auto_most_cells(bit [`MT_FIELDS-1:0] keep);
      int most;
      most = (auto_room(keep) - `MT_REC_EMPTY_W) / `MT_ECODE_W;
      return (most > `MT_CELLS) ? `MT_CELLS : most;
    endfunction

    // A configuration in mode 6 or 7 for planned crossings, with P at least
    // the record of widest cells, and exactly that long when tight is set
    function mt_tb_config auto_config(int mode, int limit, int widest, bit tight, bit [`MT_FIELDS-1:0] keep);
      mt_tb_config next;
      int          most;
      next = new();
      next.draw_datapath(rng);
      foreach (next.gain[i]) next.gain[i] = `MT_RST_GAIN;
      if (is_topology_b(mode)) next.draw_weights_b(rng);
      next.draw_link_settings(rng);
      next.link_enable = '1;
      next.draw_frame_words(rng);
      next.auto_max_cells = widest;
      most = (tight ? record_width(widest) : auto_room(keep)) / `MT_LATENTS;
      next.latent_width = rng.range(`MT_LW_MIN, (most < `MT_LW_MAX) ? most : `MT_LW_MAX);
      if (!next.draw_mode_table(rng, MAX_LINKS, keep, mode))
        $fatal(1, "no table for mode %0d with records of %0d cells fits %0d links", mode, widest, MAX_LINKS);
      if (tight) next.payload_cap = next.payload_width(mode);
      next.auto_max_cells = limit;
      next.tag_offset = u_source.fe_delay;
      return next;
    endfunction

    // Bring-up with the configuration given, the encoder's weights written
    // when asked. The occupancy is planned from the commit's crossing on.
    task bring_up_auto(mt_tb_config next, bit weights, output longint target_period);
      power_up();
      read_regs(`MT_REG_ID, 5);
      write_settings(next);
      write_block(next, `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1, weights);
      write_block(next, `MT_REG_DENSE_WEIGHT_BASE, `MT_REG_DENSE_SHIFT_BASE + `MT_LATENTS - 1, weights);
      if (!weights) next.clear_encoder();
      shadow.copy_from(next);
      planned_layout = new();
      planned_layout.copy_from(next);
      u_source.keep_codes = 1'b1;
      commit(400, target_period);
      planned_period = target_period;
    endtask

    // Frames that the test reads again after they have passed
    task want_frames(longint first, longint last);
      for (longint p = first; p <= last; p++) frame_wanted[frame_cycle(p)] = 1'b1;
      if (WITH_DUT != 0) load_window_frames();
    endtask


    // Occupancies next to the limit whose expected frames were checked, by mode
    int auto_near [8][3];
    int auto_frames_checked;

    // The expected frame of a planned crossing against the choice and the
    // record format of the specification. Returns 1 for a record frame.
    function bit check_planned_frame(longint period, string what);
      bit [FRAME_BITS-1:0] frame;
      mt_tb_config         layout;
      bit [`MT_CELLS-1:0]  cells;
      int                  count;
      int                  limit;
      int                  crossing;
      int                  flags;
      int                  code;
      int                  position;
      int                  wrong;
      bit                  record;
      string               where;

      layout = new();
      layout.copy_from(planned_layout);
      layout.mode = planned_mode[period];
      cells = planned_cells[period];
      count = $countones(cells);
      limit = planned_limit[period];
      crossing = u_source.crossing_at(u_source.phase0_of(period));
      where = $sformatf("%s: expected frame of crossing %0d (occupancy %0d, mode %0d, limit %0d)", what, crossing,
                        count, layout.mode, limit);
      if (!frame_expected.exists(frame_cycle(period))) begin
        tb_log.error($sformatf("%s: no expected frame at cycle %0d", where, frame_cycle(period)));
        return 1'b0;
      end
      frame = frame_expected[frame_cycle(period)];
      auto_frames_checked++;
      record = count <= limit;
      flags = layout.field_value(frame, `MT_FIELD_FLAGS);
      wrong = 0;
      code = layout.field_value(frame, `MT_FIELD_MODE);
      if (code != (record ? `MT_FRAME_MODE_RECORD : is_topology_b(layout.mode) ? `MT_MODE_ENCODER_B : `MT_MODE_ENCODER)) begin
        tb_log.error($sformatf("%s: mode field %0d, the choice gives the %s", where, code,
                               record ? "record" : "latents"));
        return record;
      end
      if (layout.field_enable[`MT_FIELD_TAG] && layout.field_value(frame, `MT_FIELD_TAG) != crossing) wrong++;
      if (flags[`MT_FLAG_TRUNC]) wrong++;
      if (layout.field_enable[`MT_FIELD_POINTER] &&
          layout.field_value(frame, `MT_FIELD_POINTER) != (record ? 0 : `MT_POINTER_NONE))
        wrong++;
      if (wrong != 0) tb_log.error($sformatf("%s: crossing tag, truncation flag or record pointer wrong", where));
      if (!record) begin
        if (count == limit + 1) auto_near[layout.mode][2]++;
        return 1'b0;
      end

      // The record: crossing, count, flags, map and codes, then zeros up to P
      wrong = 0;
      if (payload_bits(layout, frame, 0, `MT_CNUM_W) != crossing) wrong++;
      if (payload_bits(layout, frame, `MT_CNUM_W, `MT_REC_COUNT_W) != count) wrong++;
      if (payload_bits(layout, frame, `MT_CNUM_W + `MT_REC_COUNT_W, 3) !=
          (flags[`MT_FLAG_LINK] << 1 | flags[`MT_FLAG_STROBE] << 2))
        wrong++;
      for (int i = 0; i < `MT_CELLS; i++) if (payload_bits(layout, frame, `MT_REC_HDR_W + i, 1) != cells[i]) wrong++;
      position = `MT_REC_EMPTY_W;
      for (int i = 0; i < `MT_CELLS; i++) begin
        if (!cells[i]) continue;
        if (!u_source.codes_of.exists(period) ||
            payload_bits(layout, frame, position, `MT_ECODE_W) != u_source.codes_of[period][`MT_CODE_W*i+:`MT_CODE_W])
          wrong++;
        position += `MT_ECODE_W;
      end
      for (int b = position; b < layout.payload_cap; b++) if (payload_bits(layout, frame, b, 1) != 0) wrong++;
      if (wrong != 0)
        tb_log.error($sformatf("%s: %0d record bits differ from the crossing's own record", where, wrong));
      if (count == limit - 1) auto_near[layout.mode][0]++;
      if (count == limit) auto_near[layout.mode][1]++;
      return 1'b1;
    endfunction

    // Every occupancy next to the limit that a mode can have was checked in it
    function void report_near(int modes [$]);
      string names [3] = '{"limit - 1", "limit", "limit + 1"};
      if (WITH_DUT == 0) return;
      $display("%0d expected frames checked against the choice and the record format", auto_frames_checked);
      foreach (modes[i]) begin
        $display("mode %0d: frames at the limit - 1, the limit and the limit + 1: %0d, %0d, %0d", modes[i],
                 auto_near[modes[i]][0], auto_near[modes[i]][1], auto_near[modes[i]][2]);
        foreach (names[j])
          if (auto_near[modes[i]][j] == 0)
            tb_log.error($sformatf("mode %0d: no frame at occupancy %s checked", modes[i], names[j]));
      end
    endfunction

    // Record and latents frames of each automatic mode, seen by the mode watch
    function void report_choices(int modes [$]);
      if (WITH_DUT == 0) return;
      foreach (modes[i]) begin
        if (!is_automatic(modes[i])) continue;
        if (record_frames[modes[i]] == 0) tb_log.error($sformatf("no record frame seen in mode %0d", modes[i]));
        if (mode_frames[modes[i]] == record_frames[modes[i]])
          tb_log.error($sformatf("no latents frame seen in mode %0d", modes[i]));
      end
    endfunction

    // Commits between the automatic modes and every other mode
    //
    // A Poisson load about the limit in the automatic modes, so that they send
    // both kinds of frame, and records of 1.1 x P in the threshold-sum mode,
    // so that records are queued where it is left. Every table keeps the mode
    // and error flags fields, and every target frame and the frame after it
    // are checked against the discard rules.
    function real auto_load(mt_tb_config next);
      return (record_width(next.auto_max_cells) + 5.0) / next.payload_cap;
    endfunction

    // The limit stays below 48 cells, so that every cell at its maximum code
    // gives latents in the commits between the two topologies
    task auto_step(int mode);
      mt_tb_config next;
      bit          from_threshold;
      next = new();
      next.copy_from(shadow);
      from_threshold = active.mode == `MT_MODE_THRESHOLD;
      next.bc_n = fit_bc_n(rng.range(1, 16));
      if (mode == `MT_MODE_THRESHOLD) draw_threshold_table(next, FIELD_MODE | FIELD_FLAGS);
      else walk_table(next, mode, FIELD_MODE | FIELD_FLAGS);
      if (next.auto_max_cells >= `MT_CELLS) next.auto_max_cells = `MT_CELLS - 1;
      write_settings(next);
      $display("auto_commits: mode %0d to %0d%s", active.mode, mode,
               is_automatic(mode) ? $sformatf(", limit %0d, P %0d", next.auto_max_cells, next.payload_cap) : "");
      if (mode == `MT_MODE_THRESHOLD)
        commit_planned(next, 1'b0, 1'b1, 1'b1, rng.range(300, 400), 1'b0, 1.1);
      else
        commit_planned(next, from_threshold, 1'b0, from_threshold, rng.range(300, 400), 1'b1,
                       is_automatic(mode) ? auto_load(next) : -1.0);
      wait_periods(rng.range(60, 120));
    endtask

    // Between the two automatic modes with the new topology's weights in the
    // same commit, every cell at its maximum code around the target
    task auto_topology_step(int mode);
      mt_tb_config next;
      next = new();
      next.copy_from(shadow);
      next.mode = mode;
      draw_weights(next, mode);
      $display("auto_commits: mode %0d to %0d with new weights", active.mode, mode);
      commit_checked(next, $sformatf("mode %0d to %0d", active.mode, mode));
      expect_committed($sformatf("mode %0d with new weights", mode));
      u_source.cells.plan_load(u_source.period_next() + 2, active, auto_load(active) * active.payload_cap);
      wait_periods(rng.range(40, 80));
    endtask

    task test_auto_commits();
      mt_tb_config next;
      int          others [$];
      int          autos [2];
      int          modes [$];
      longint      target_period;
      int          limit;

      autos = rng.chance(50) ? '{`MT_MODE_AUTO, `MT_MODE_AUTO_B} : '{`MT_MODE_AUTO_B, `MT_MODE_AUTO};
      usable_modes(modes, FIELD_MODE | FIELD_FLAGS);
      start_threshold_watch();
      limit = rng.range(0, (auto_most_cells('0) < 12) ? auto_most_cells('0) : 12);
      next = auto_config(autos[0], limit, auto_most_cells(FIELD_MODE | FIELD_FLAGS), 1'b0,
                         FIELD_MODE | FIELD_FLAGS);
      bring_up_auto(next, 1'b1, target_period);
      u_source.cells.plan_load(target_period, next, auto_load(next) * next.payload_cap);
      switch_at = frame_cycle(target_period);
      watch.plan_table(switch_at, next);
      walk_topology_b = is_topology_b(autos[0]);
      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      start_mode_watch();
      wait_periods(60);

      // Each automatic mode to every mode but the other one and back, in a
      // random order, then on to the other automatic mode
      foreach (autos[a]) begin
        others.delete();
        foreach (modes[i]) if (!is_automatic(modes[i])) others.insert(rng.range(0, others.size()), modes[i]);
        foreach (others[i]) begin
          auto_step(others[i]);
          auto_step(autos[a]);
        end
        auto_topology_step(autos[1-a]);
      end
      report_modes(modes);
      report_choices(modes);
      report_stream("auto_commits");
      check_planned();
    endtask

    // AUTO_MAX_CELLS under traffic
    //
    // Each commit changes the limit, and one of them the mode as well. From
    // a few crossings before the target to a few after it every crossing has
    // the same occupancy, between the old limit and the new one, so the
    // frames before the target go one way and those from it on the other.
    // After that the occupancy stays next to the new limit. The expected
    // frames of every planned crossing are checked against the choice and the
    // record format, and the scoreboard checks the block against them.
    localparam int AUTO_AROUND = 6;
    localparam int AUTO_STRETCH = 40;

    task auto_limit_step(longint target_period, int mode, int old_limit, int limit, output longint last);
      int low;
      int high;
      bit [`MT_CELLS-1:0] cells;
      low = (old_limit < limit) ? old_limit : limit;
      high = (old_limit < limit) ? limit : old_limit;
      cells = draw_cells((low < high) ? rng.range(low + 1, high) : occupancy_near(limit));
      planned_period = target_period - AUTO_AROUND;
      repeat (AUTO_AROUND) plan_occupancy(cells, active.mode, old_limit);
      repeat (AUTO_AROUND) plan_occupancy(cells, mode, limit);
      repeat (AUTO_STRETCH) plan_occupancy(draw_cells(occupancy_near(limit)), mode, limit);
      last = planned_period - 1;
      want_frames(target_period - AUTO_AROUND, last);
    endtask

    function void check_limit_step(longint target_period, longint last, string what);
      int records [2];
      int frames [2];
      int side;
      if (WITH_DUT == 0) return;
      records = '{0, 0};
      frames = '{0, 0};
      for (longint p = target_period - AUTO_AROUND; p <= last; p++) begin
        if (!is_automatic(planned_mode[p])) continue;
        side = (p < target_period) ? 0 : 1;
        if (check_planned_frame(p, what)) records[side] += (p < target_period + AUTO_AROUND);
        frames[side] += (p < target_period + AUTO_AROUND);
      end
      $display("%s: %0d of %0d record frames before the target, %0d of %0d from it on", what, records[0], frames[0],
               records[1], frames[1]);
    endfunction

    task test_auto_limit_commits();
      mt_tb_config next;
      int          autos [2];
      int          modes [$];
      int          most;
      int          limits [$];
      int          old_limit;
      longint      target_period;
      longint      last;
      string       what;

      autos = rng.chance(50) ? '{`MT_MODE_AUTO, `MT_MODE_AUTO_B} : '{`MT_MODE_AUTO_B, `MT_MODE_AUTO};
      most = auto_most_cells('0);
      if (most < 2) $fatal(1, "no room for records of two cells at %0d links", MAX_LINKS);

      // The limit rises to the most that P takes, falls to 0 and goes back up.
      // Each draw is a statement of its own, so that both passes draw in the
      // same order.
      limits.push_back(rng.range(1, (most < 8) ? most : 8));
      limits.push_back(most);
      limits.push_back(0);
      limits.push_back(rng.range(1, most - 1));
      next = auto_config(autos[0], limits[0], most, 1'b0, '0);
      bring_up_auto(next, 1'b1, target_period);
      $display("auto_limit_commits: mode %0d, P %0d, limits %0d, %0d, %0d, %0d, then mode %0d", autos[0],
               next.payload_cap, limits[0], limits[1], limits[2], limits[3], autos[1]);
      auto_limit_step(target_period, autos[0], 0, limits[0], last);
      wait_cycle(frame_cycle(target_period) + SLOT);
      activate(frame_cycle(target_period), shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      start_mode_watch();
      wait_cycle(frame_cycle(last) + 1);
      check_limit_step(target_period, last, "bring-up");

      foreach (autos[a]) begin
        for (int i = (a == 0) ? 1 : 0; i < limits.size(); i++) begin
          next.copy_from(shadow);
          old_limit = next.auto_max_cells;
          next.auto_max_cells = limits[i];
          if (a == 1 && i == 0) begin
            next.mode = autos[1];
            write_reg(`MT_REG_MODE, 8'(next.mode));
          end
          write_block(next, `MT_REG_AUTO_MAX_CELLS, `MT_REG_AUTO_MAX_CELLS);
          shadow.copy_from(next);
          commit(rng.range(280, 350), target_period);
          what = $sformatf("limit %0d to %0d in mode %0d", old_limit, limits[i], next.mode);
          if (mode_watched) plan_mode(frame_cycle(target_period), next);
          auto_limit_step(target_period, next.mode, old_limit, limits[i], last);
          wait_cycle(frame_cycle(target_period) + SLOT);
          activate(frame_cycle(target_period), shadow);
          read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
          wait_cycle(frame_cycle(last) + 1);
          check_limit_step(target_period, last, what);
        end
        modes.push_back(autos[a]);
      end
      report_modes(modes);
      report_choices(modes);
      report_near(modes);
    endtask

    // Record upsets in the automatic modes
    //
    // Each injection meets one planned crossing n and is judged against the
    // specification, since the model knows nothing of upsets. The scoreboard
    // leaves frame n to the test and checks every other frame, so an upset
    // that spoiled a neighbour would show there. The table's P is exactly the
    // longest record that the limit lets through.
    //
    //  * A map bit of the record set or cleared, or a bit of its length
    //    flipped: count and length disagree.
    //  * A bit of the count chain's count flipped so that a crossing above the
    //    limit is sent as its record, longer than P.
    //  * A bit of the mode value that the packer takes flipped, in a record
    //    and in a latents frame.
    //
    // In the first two the frame must carry the record cut to no cells and
    // the truncation flag, in the last a mode field that the mode never sends.
    typedef enum int {
      AUTO_UPSET_MAP_SET,
      AUTO_UPSET_MAP_CLEAR,
      AUTO_UPSET_LENGTH,
      AUTO_UPSET_CHOICE,
      AUTO_UPSET_MODE_RECORD,
      AUTO_UPSET_MODE_LATENTS
    } auto_upset_e;

    localparam int AUTO_UPSET_GAP = 3;

    longint      auto_upset_period [$];
    auto_upset_e auto_upset_kind [$];
    longint      auto_upset_cycle [$];
    int          auto_upset_bit [$];
    bit          auto_capturing = 1'b0;
    int          auto_upsets_judged;

    function string upset_text(auto_upset_e kind);
      case (kind)
        AUTO_UPSET_MAP_SET:     return "map bit set";
        AUTO_UPSET_MAP_CLEAR:   return "map bit cleared";
        AUTO_UPSET_LENGTH:      return "length bit flipped";
        AUTO_UPSET_CHOICE:      return "count-chain bit flipped";
        AUTO_UPSET_MODE_RECORD: return "mode value bit flipped in a record frame";
        AUTO_UPSET_MODE_LATENTS: return "mode value bit flipped in a latents frame";
        default:                return "unknown";
      endcase
    endfunction

    function int cell_where(bit [`MT_CELLS-1:0] cells, bit value);
      int picks [$];
      for (int i = 0; i < `MT_CELLS; i++) if (cells[i] == value) picks.push_back(i);
      return picks[rng.range(0, picks.size() - 1)];
    endfunction

    function int set_bit_of(int value);
      int picks [$];
      for (int b = 0; b < `MT_REC_COUNT_W; b++) if (value[b]) picks.push_back(b);
      return picks[rng.range(0, picks.size() - 1)];
    endfunction

    // Crossing n of an injection after a few free crossings. The mode value
    // flips take the bit given.
    function void plan_auto_upset(auto_upset_e kind, int mode, int limit, int flip_bit);
      bit [`MT_CELLS-1:0] cells;
      record_register_e   register;
      int                 position;
      longint             n;
      repeat (AUTO_UPSET_GAP) plan_occupancy(draw_cells(occupancy_near(limit)), mode, limit);
      position = `MT_TP_RECORD;
      case (kind)
        AUTO_UPSET_MAP_SET: begin
          cells = draw_cells(rng.range(0, limit));
          flip_bit = cell_where(cells, 1'b0);
          register = RECORD_FIELD_MAP;
        end
        AUTO_UPSET_MAP_CLEAR: begin
          cells = draw_cells(rng.range(1, limit));
          flip_bit = cell_where(cells, 1'b1);
          register = RECORD_FIELD_MAP;
        end
        AUTO_UPSET_LENGTH: begin
          cells = draw_cells(rng.range(0, limit));
          flip_bit = rng.range(0, `MT_START_W - 1);
          register = RECORD_LENGTH;
        end
        AUTO_UPSET_CHOICE: begin
          cells = draw_cells(limit + 1);
          flip_bit = set_bit_of(limit + 1);
          register = RECORD_CELLS;
        end
        default: begin
          cells = draw_cells((kind == AUTO_UPSET_MODE_RECORD) ? rng.range(0, limit) : rng.range(limit + 1, `MT_CELLS));
          register = PACKER_MODE;
          position = `MT_TP_PAYLOAD;
        end
      endcase
      n = planned_period;
      plan_occupancy(cells, mode, limit);
      auto_upset_period.push_back(n);
      auto_upset_kind.push_back(kind);
      auto_upset_cycle.push_back(u_source.phase0_of(n) + position);
      auto_upset_bit.push_back(flip_bit);
      record_flip_register[u_source.phase0_of(n) + position] = register;
      record_flip_bit[u_source.phase0_of(n) + position] = flip_bit;
      checks_off_plan[u_source.phase0_of(n) + position - 2] = (register == PACKER_MODE) ? 2'b10 : 2'b01;
    endfunction

    // The injections from index first on: their frames read again, and each
    // frame n left to the test
    task arm_auto_upsets(int first);
      want_frames(auto_upset_period[first] - AUTO_UPSET_GAP, planned_period - 1);
      if (WITH_DUT == 0) return;
      for (int i = first; i < auto_upset_period.size(); i++) begin
        scoreboard_mask[frame_cycle(auto_upset_period[i])] = '1;
        scoreboard_fill[frame_cycle(auto_upset_period[i])] = frame_expected[frame_cycle(auto_upset_period[i])];
      end
      if (!auto_capturing) begin
        auto_capturing = 1'b1;
        fork
          capture_frames();
        join_none
      end
    endtask

    // Record frame cut to no cells: its crossing number and its link and
    // strobe bits, count 0, an empty map, its own truncation bit, zeros from
    // bit 69 up, and the frame's truncation flag
    function void check_cut(string what, longint n, bit [FRAME_BITS-1:0] expected, bit [FRAME_BITS-1:0] got);
      mt_tb_config layout;
      int          flags;
      int          wrong;
      int          crossing;
      layout = new();
      layout.copy_from(planned_layout);
      layout.mode = planned_mode[n];
      crossing = u_source.crossing_at(u_source.phase0_of(n));
      flags = layout.field_value(expected, `MT_FIELD_FLAGS);
      if (layout.field_value(got, `MT_FIELD_MODE) != `MT_FRAME_MODE_RECORD)
        tb_log.error($sformatf("%s: frame with mode field %0d, not a record frame", what,
                               layout.field_value(got, `MT_FIELD_MODE)));
      wrong = 0;
      if (payload_bits(layout, got, 0, `MT_CNUM_W) != crossing) wrong++;
      if (payload_bits(layout, got, `MT_CNUM_W, `MT_REC_COUNT_W) != 0) wrong++;
      if (payload_bits(layout, got, `MT_CNUM_W + `MT_REC_COUNT_W, 3) !=
          (1 | flags[`MT_FLAG_LINK] << 1 | flags[`MT_FLAG_STROBE] << 2))
        wrong++;
      for (int b = `MT_REC_HDR_W; b < layout.payload_cap; b++) if (payload_bits(layout, got, b, 1) != 0) wrong++;
      if (wrong != 0)
        tb_log.error($sformatf("%s: record not cut to no cells: %0d payload bits wrong, crossing %0d, count %0d, record flags %0d, %0d map bits set",
                               what, wrong, payload_bits(layout, got, 0, `MT_CNUM_W),
                               payload_bits(layout, got, `MT_CNUM_W, `MT_REC_COUNT_W),
                               payload_bits(layout, got, `MT_CNUM_W + `MT_REC_COUNT_W, 3),
                               $countones(payload_bits(layout, got, `MT_REC_HDR_W, 24)) +
                               $countones(payload_bits(layout, got, `MT_REC_HDR_W + 24, 24))));
      flags = layout.field_value(got, `MT_FIELD_FLAGS);
      if (!flags[`MT_FLAG_TRUNC])
        tb_log.error($sformatf("%s: record frame cut to no cells without the truncation flag", what));
    endfunction

    function void judge_auto_upset(int index);
      mt_tb_config         layout;
      longint              n;
      longint              at;
      string               what;
      bit [FRAME_BITS-1:0] expected;
      bit [FRAME_BITS-1:0] got;
      int                  field;
      bit                  record_planned;

      n = auto_upset_period[index];
      at = frame_cycle(n);
      layout = new();
      layout.copy_from(planned_layout);
      layout.mode = planned_mode[n];
      what = $sformatf("upset %0d (%s, bit %0d, mode %0d, limit %0d, occupancy %0d, crossing %0d)", index,
                       upset_text(auto_upset_kind[index]), auto_upset_bit[index], layout.mode, planned_limit[n],
                       $countones(planned_cells[n]), u_source.crossing_at(u_source.phase0_of(n)));
      if (!record_flip_before.exists(auto_upset_cycle[index])) begin
        tb_log.error($sformatf("%s: the flip was not made", what));
        return;
      end
      if (!frame_expected.exists(at) || !frame_block.exists(at)) begin
        tb_log.error($sformatf("%s: no frame at cycle %0d to judge", what, at));
        return;
      end
      expected = frame_expected[at];
      got = frame_block[at];

      // The plan must give the expected frame the choice of the specification
      record_planned = auto_upset_kind[index] != AUTO_UPSET_CHOICE && auto_upset_kind[index] != AUTO_UPSET_MODE_LATENTS;
      if (check_planned_frame(n, what) != record_planned) return;
      auto_upsets_judged++;

      case (auto_upset_kind[index])
        AUTO_UPSET_MODE_RECORD, AUTO_UPSET_MODE_LATENTS: begin
          field = layout.field_value(got, `MT_FIELD_MODE);
          $display("%s: the frame's mode field reads %0d", what, field);
          if (mode_field_allowed(layout.mode, field))
            tb_log.error($sformatf("%s: mode field %0d, a code that mode %0d sends", what, field, layout.mode));
        end
        default: begin
          check_cut(what, n, expected, got);
          $display("%s: the frame carries mode field %0d, record count %0d, truncation flag %0d", what,
                   layout.field_value(got, `MT_FIELD_MODE), payload_bits(layout, got, `MT_CNUM_W, `MT_REC_COUNT_W),
                   layout.field_value(got, `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1);
        end
      endcase
    endfunction

    // Both automatic modes in a random order, the same table in each; the
    // second is entered by a commit of MODE alone
    task run_auto_upsets(string name, auto_upset_e kinds [$], int repeats);
      mt_tb_config next;
      int          autos [2];
      int          modes [$];
      int          most;
      int          limit;
      int          first;
      longint      target_period;

      autos = rng.chance(50) ? '{`MT_MODE_AUTO, `MT_MODE_AUTO_B} : '{`MT_MODE_AUTO_B, `MT_MODE_AUTO};
      most = auto_most_cells('0);
      limit = rng.range(2, (most < 10) ? most : 10);
      next = auto_config(autos[0], limit, limit, 1'b1, '0);
      bring_up_auto(next, !lean_bring_up, target_period);
      $display("%s: P %0d, limit %0d, modes %0d then %0d", name, next.payload_cap, limit, autos[0], autos[1]);

      foreach (autos[a]) begin
        if (a == 1) begin
          next.copy_from(shadow);
          next.mode = autos[1];
          write_reg(`MT_REG_MODE, 8'(next.mode));
          shadow.copy_from(next);
          commit(300, target_period);
          if (mode_watched) plan_mode(frame_cycle(target_period), next);
          planned_period = target_period;
        end
        first = auto_upset_period.size();
        repeat (AUTO_UPSET_GAP) plan_occupancy(draw_cells(occupancy_near(limit)), autos[a], limit);
        for (int r = 0; r < repeats; r++) foreach (kinds[k]) plan_auto_upset(kinds[k], autos[a], limit, r % `MT_MODE_W);
        repeat (AUTO_UPSET_GAP) plan_occupancy(draw_cells(occupancy_near(limit)), autos[a], limit);
        arm_auto_upsets(first);
        wait_cycle(frame_cycle(target_period) + SLOT);
        activate(frame_cycle(target_period), shadow);
        read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
        if (a == 0) start_mode_watch();
        wait_cycle(frame_cycle(planned_period - 1) + 1);
        if (WITH_DUT != 0)
          for (int i = first; i < auto_upset_period.size(); i++) judge_auto_upset(i);
        modes.push_back(autos[a]);
      end
      if (WITH_DUT != 0) begin
        if (record_flips_done != auto_upset_period.size())
          tb_log.error($sformatf("%0d flips made, %0d planned", record_flips_done, auto_upset_period.size()));
        if (auto_upsets_judged != auto_upset_period.size())
          tb_log.error($sformatf("%0d of %0d injections judged", auto_upsets_judged, auto_upset_period.size()));
        $display("%s: %0d injections judged", name, auto_upsets_judged);
      end
      report_modes(modes);
    endtask

    task test_auto_upset_disagree();
      auto_upset_e kinds [$] = '{AUTO_UPSET_LENGTH};
      run_auto_upsets("auto_upset_disagree", kinds, 5);
    endtask

    // The map's population count against the length, with the count field
    // left as the selector wrote it
    task test_auto_upset_map();
      auto_upset_e kinds [$] = '{AUTO_UPSET_MAP_SET, AUTO_UPSET_MAP_CLEAR};
      run_auto_upsets("auto_upset_map", kinds, 3);
    endtask

    task test_auto_upset_long();
      auto_upset_e kinds [$] = '{AUTO_UPSET_CHOICE};
      run_auto_upsets("auto_upset_long", kinds, 6);
    endtask

    // Each of the three bits in a record and in a latents frame of each mode
    task test_auto_upset_mode_field();
      auto_upset_e kinds [$] = '{AUTO_UPSET_MODE_RECORD, AUTO_UPSET_MODE_LATENTS};
      run_auto_upsets("auto_upset_mode_field", kinds, 3);
    endtask

    task run_auto_changes_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "auto_commits":          test_auto_commits();
        "auto_limit_commits":    test_auto_limit_commits();
        "auto_upset_disagree":   test_auto_upset_disagree();
        "auto_upset_map":        test_auto_upset_map();
        "auto_upset_long":       test_auto_upset_long();
        "auto_upset_mode_field": test_auto_upset_mode_field();
        default:                 found = 1'b0;
      endcase
    endtask
