// Frame CRC tests, included inside mt_conc_tests

    // Tables with the CRC field

    // Half word of the CRC field: 0 low, 1 high
    function int crc_half(mt_tb_config layout);
      return (layout.field_start[`MT_FIELD_CRC] % `MT_LINK_W) / CRC_ALIGN;
    endfunction

    // Fields that a mode requires beside the payload
    function bit crc_required(int mode, int kind);
      return kind == `MT_FIELD_PAYLOAD || kind == `MT_FIELD_CRC ||
             (mode == `MT_MODE_THRESHOLD && kind == `MT_FIELD_POINTER) ||
             (sends_latents(mode) && kind == `MT_FIELD_MODE) || (is_automatic(mode) && kind == `MT_FIELD_FLAGS);
    endfunction

    function int crc_smallest(int mode, bit [`MT_FIELDS-1:0] keep);
      mt_tb_config sizes;
      int          bits;
      sizes = new();
      bits = smallest_payload(mode);
      for (int k = 0; k < `MT_FIELDS; k++)
        if (k != `MT_FIELD_PAYLOAD && (crc_required(mode, k) || keep[k])) bits += sizes.field_width(k);
      return bits;
    endfunction

    // Modes whose smallest table with the CRC field and the kept ones fits `links` links
    function void crc_modes_at(int links, ref int modes [$], input bit [`MT_FIELDS-1:0] keep = '0);
      modes.delete();
      for (int m = 0; m < 8; m++) if (crc_smallest(m, keep) <= `MT_LINK_W * links) modes.push_back(m);
    endfunction

    // Fewest links that carry a CRC table with the kept fields in some mode
    function int crc_least_links(bit [`MT_FIELDS-1:0] keep = '0);
      int modes [$];
      for (int links = 1; links <= MAX_LINKS; links++) begin
        crc_modes_at(links, modes, keep);
        if (modes.size() > 0) return links;
      end
      $fatal(1, "no CRC table fits %0d links", MAX_LINKS);
      return MAX_LINKS;
    endfunction

    // Starts of the fields over exactly `links` links, the CRC field in the
    // half word asked for (0 low, 1 high, -1 either). Random orders come
    // first, then the CRC field at bit 0 or on the last half word, which are
    // a low and a high half.
    function bit crc_place(mt_tb_config next, int links, int half);
      for (int tries = 0; tries < 40; tries++)
        if (spread_fields(next, links) && (half < 0 || crc_half(next) == half)) return 1'b1;
      if (half == 1) return spread_fields(next, links, -1, `MT_FIELD_CRC);
      return spread_fields(next, links, `MT_FIELD_CRC, -1);
    endfunction

    // A table of `mode` over exactly `links` links with the CRC field on: the
    // mode's own fields and the kept ones, a payload the mode fills, and the
    // other fields at random while they fit. Returns 0 when it cannot fit.
    function bit crc_mode_table(mt_tb_config next, int mode, int links, int half = -1,
                                bit [`MT_FIELDS-1:0] keep = '0);
      int room;
      int most;
      int extra;
      int optional [$];

      next.mode = mode;
      room = `MT_LINK_W * links;
      for (int k = 0; k < `MT_FIELDS; k++) begin
        next.field_enable[k] = crc_required(mode, k) || keep[k];
        if (next.field_enable[k] && k != `MT_FIELD_PAYLOAD) room -= next.field_width(k);
        if (!next.field_enable[k]) optional.insert(rng.range(0, optional.size()), k);
      end
      if (room < smallest_payload(mode)) return 1'b0;

      // the payload
      most = room / `MT_LATENTS;
      if (most > `MT_LW_MAX) most = `MT_LW_MAX;
      case (mode)
        `MT_MODE_THRESHOLD: next.payload_cap = rng.range(`MT_REC_EMPTY_W, (room < 200) ? room : 200);
        `MT_MODE_BEST_CHOICE: begin
          next.bc_n = rng.range(`MT_BC_N_MIN, (room / `MT_BC_PAIR_W < `MT_BC_N_MAX) ? room / `MT_BC_PAIR_W : `MT_BC_N_MAX);
          next.payload_cap = `MT_BC_PAIR_W * next.bc_n;
        end
        `MT_MODE_STC:       next.payload_cap = `MT_STC_PAYLOAD_W;
        `MT_MODE_REPEATER:  next.payload_cap = `MT_RAW_PAYLOAD_W;
        `MT_MODE_AUTO, `MT_MODE_AUTO_B: begin
          next.latent_width = rng.range(`MT_LW_MIN, most);
          most = (room - `MT_REC_EMPTY_W) / `MT_ECODE_W;
          next.auto_max_cells = rng.range(0, (most < `MT_CELLS) ? most : `MT_CELLS);
          next.payload_cap = next.payload_width(mode);
        end
        default: begin
          next.latent_width = rng.range(`MT_LW_MIN, most);
          next.payload_cap = next.payload_width(mode);
        end
      endcase
      extra = room - next.payload_cap;
      if (extra > (1 << `MT_CAP_W) - 1 - next.payload_cap) extra = (1 << `MT_CAP_W) - 1 - next.payload_cap;
      if (extra > 0 && rng.chance(50)) next.payload_cap += rng.range(1, (extra < 24) ? extra : 24);
      room -= next.payload_cap;

      foreach (optional[i]) begin
        if (next.field_width(optional[i]) > room || !rng.chance(60)) continue;
        next.field_enable[optional[i]] = 1'b1;
        room -= next.field_width(optional[i]);
      end
      if (!crc_place(next, links, half)) return 1'b0;
      if (next.check_status(MAX_LINKS) != 8'h00)
        $fatal(1, "CRC table of mode %0d over %0d links fails the table check (%02h)", mode, links,
               next.check_status(MAX_LINKS));
      return 1'b1;
    endfunction

    // A CRC table in a mode drawn among those that fit `links` links
    function void crc_any_table(mt_tb_config next, int links, int half = -1, bit [`MT_FIELDS-1:0] keep = '0);
      int modes [$];
      crc_modes_at(links, modes, keep);
      if (modes.size() == 0) $fatal(1, "no CRC table with the fields %02h fits %0d links", keep, links);
      for (int tries = 0; tries < 100; tries++)
        if (crc_mode_table(next, modes[rng.range(0, modes.size() - 1)], links, half, keep)) return;
      $fatal(1, "no CRC table fits %0d links", links);
    endfunction

    // Weights of the topology that the new mode reads, half the time, as the
    // walks write them
    task crc_weights(mt_tb_config next);
      if (!sends_latents(next.mode) || is_topology_b(next.mode) == walk_topology_b || rng.chance(50)) return;
      draw_weights(next, next.mode);
      write_weights(next);
      walk_topology_b = is_topology_b(next.mode);
    endtask

    // Commit of the shadow written as next, with an output link reset on the
    // target crossing when asked
    task crc_commit(mt_tb_config next, int ahead = 300, bit reset_on_target = 1'b0);
      longint target_period;
      longint switch_at;
      write_settings(next);
      shadow.copy_from(next);
      commit(ahead, target_period);
      if (reset_on_target) u_source.fcmd_plan[target_period] = `MT_FCMD_OUT_LINK_RESET;
      switch_at = u_source.phase0_of(target_period) + L;
      if (mode_watched) plan_mode(switch_at, next);
      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // Cells for the frames of the active mode: loads near P for threshold-sum,
    // occupancies around the limit in modes 6 and 7, and showers or random
    // codes otherwise
    function void crc_cells();
      if (active.mode == `MT_MODE_THRESHOLD) set_load(0.8);
      else if (is_automatic(active.mode)) set_occupancy(active.auto_max_cells + 0.5);
      else u_source.cells.kind = rng.chance(50) ? CELLS_SHOWER : CELLS_RANDOM;
    endfunction

    // The monitor checks a frame CRC_LAG cycles after it leaves, so its
    // counts cover every frame up to now only after that wait.
    task crc_settle();
      wait_cycle(cycle + CRC_LAG + 2 * SLOT);
    endtask

    function void crc_require(string what, int count, int least);
      if (WITH_DUT == 0) return;
      $display("%s: %0d", what, count);
      if (count < least) tb_log.error($sformatf("%s: %0d, fewer than %0d", what, count, least));
    endfunction

    function int crc_count_at(int start);
      return crc_frames_at.exists(start) ? crc_frames_at[start] : 0;
    endfunction

    // Start of a CRC test: gains and thresholds that the cell source can
    // choose cells by, then a CRC table in a mode that fits the build
    task crc_bring_up(bit [`MT_FIELDS-1:0] keep = '0);
      mt_tb_config next;
      bring_up(keep);
      next = new();
      next.copy_from(shadow);
      write_thresholds(next);
      crc_any_table(next, rng.range(crc_least_links(keep), MAX_LINKS), -1, keep);
      crc_weights(next);
      crc_commit(next);
      crc_cells();
      wait_periods(30);
    endtask

    // Tests

    // The CRC field at bit 0, in the high half of a word below the last, and
    // in the last half word of the last enabled link, each twice
    task test_crc_positions();
      mt_tb_config next;
      int          links;
      int          counts [int];
      int          start;
      bit          placed;
      crc_bring_up(FIELD_TAG);
      next = new();
      for (int step = 0; step < 6; step++) begin
        next.copy_from(shadow);
        links = rng.range((step % 3 == 1) ? 2 : 1, MAX_LINKS);
        placed = 1'b0;
        for (int tries = 0; tries < 200 && !placed; tries++) begin
          crc_any_table(next, links);
          case (step % 3)
            0: placed = spread_fields(next, links, `MT_FIELD_CRC, -1);
            1: placed = crc_half(next) == 1 && next.field_start[`MT_FIELD_CRC] != `MT_LINK_W * links - CRC_ALIGN;
            default: placed = spread_fields(next, links, -1, `MT_FIELD_CRC);
          endcase
        end
        if (!placed) $fatal(1, "crc_positions: no table over %0d links for step %0d", links, step);
        start = next.field_start[`MT_FIELD_CRC];
        $display("crc_positions: mode %0d over %0d links, CRC at bit %0d", next.mode, links, start);
        crc_weights(next);
        crc_commit(next, rng.range(250, 350));
        expect_committed($sformatf("CRC at bit %0d of %0d links", start, links));
        crc_cells();
        wait_periods(120);
        counts[start] = counts.exists(start) ? counts[start] + 100 : 100;
      end
      crc_settle();
      foreach (counts[s]) crc_require($sformatf("crc_positions: frames with the CRC at bit %0d", s), crc_count_at(s),
                                      counts[s]);
    endtask

    // Every OUT_LINKS from 1 to MAX_LINKS in a random order, each with the
    // CRC field in a low and in a high half word, in modes whose payload fits
    task test_crc_out_links();
      mt_tb_config next;
      int          order [$];
      int          halves [2];
      crc_bring_up();
      for (int links = 1; links <= MAX_LINKS; links++) order.insert(rng.range(0, order.size()), links);
      next = new();
      foreach (order[i]) begin
        halves = rng.chance(50) ? '{0, 1} : '{1, 0};
        foreach (halves[h]) begin
          next.copy_from(shadow);
          crc_any_table(next, order[i], halves[h]);
          crc_weights(next);
          crc_commit(next, rng.range(250, 300));
          expect_committed($sformatf("mode %0d over %0d links, CRC at bit %0d", next.mode, order[i],
                                     next.field_start[`MT_FIELD_CRC]));
          crc_cells();
          wait_periods(60);
        end
      end
      crc_settle();
      for (int links = 1; links <= MAX_LINKS; links++) begin
        crc_require($sformatf("crc_out_links: frames over %0d links with the CRC in the low half", links),
                    crc_frames_by[links][0], 50);
        crc_require($sformatf("crc_out_links: frames over %0d links with the CRC in the high half", links),
                    crc_frames_by[links][1], 50);
      end
    endtask

    // Every mode the build carries, twice in a random order, with the CRC
    // field on: record and latents frames of modes 6 and 7 both
    task test_crc_modes();
      mt_tb_config next;
      int          modes [$];
      int          order [$];
      crc_modes_at(MAX_LINKS, modes);
      crc_bring_up(FIELD_MODE);
      start_mode_watch();
      repeat (2) foreach (modes[i]) order.insert(rng.range(0, order.size()), modes[i]);
      next = new();
      foreach (order[i]) begin
        next.copy_from(shadow);
        next.bc_n = fit_bc_n(rng.range(1, 16));
        walk_table(next, order[i], FIELD_MODE | FIELD_CRC);
        commit_table(next, rng.range(250, 350));
        expect_committed($sformatf("mode %0d with the CRC at bit %0d", order[i], next.field_start[`MT_FIELD_CRC]));
        crc_cells();
        wait_periods(rng.range(100, 200));
      end
      report_modes(modes);
      crc_settle();
      foreach (modes[i])
        crc_require($sformatf("crc_modes: frames in mode %0d", modes[i]), crc_frames_in_mode[modes[i]], 150);
      foreach (modes[i])
        if (is_automatic(modes[i]))
          crc_require($sformatf("crc_modes: record frames in mode %0d", modes[i]), crc_record_frames[modes[i]], 10);
    endtask

    // Output link resets between data frames: alone, restarted inside the
    // training, on the target of a commit that moves the field and brings new
    // training settings, and with TRAIN_COUNT 0. The monitor must find
    // exactly the planned number of training frames.
    task test_crc_training();
      mt_tb_config next;
      longint      period;
      int          again;
      int          training;
      int          seen_before;
      int          checked_before;
      crc_bring_up();
      if (active.train_count < 2) begin
        next = new();
        next.copy_from(shadow);
        next.train_count = rng.range(2, 8);
        crc_commit(next);
      end
      crc_settle();
      seen_before = crc_training_frames;
      checked_before = crc_frames;
      training = 0;

      // single resets
      repeat (3) begin
        u_source.fcmd_plan[u_source.period_next() + 3] = `MT_FCMD_OUT_LINK_RESET;
        training += active.train_count;
        wait_periods(active.train_count + rng.range(3, 20));
      end

      // a second reset restarts the count
      period = u_source.period_next() + 3;
      again = rng.range(1, active.train_count - 1);
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      u_source.fcmd_plan[period + again] = `MT_FCMD_OUT_LINK_RESET;
      training += again + active.train_count;
      wait_periods(again + active.train_count + 20);

      // new training settings and a moved field, with a reset on the target
      next = new();
      next.copy_from(shadow);
      next.train_word = rng.next();
      next.train_count = rng.range(1, 12);
      crc_any_table(next, rng.range(1, MAX_LINKS));
      crc_weights(next);
      crc_commit(next, 300, 1'b1);
      training += next.train_count;
      crc_cells();
      wait_periods(next.train_count + 20);

      // no training frames with TRAIN_COUNT 0
      next.copy_from(shadow);
      next.train_count = 0;
      crc_commit(next);
      u_source.fcmd_plan[u_source.period_next() + 3] = `MT_FCMD_OUT_LINK_RESET;
      wait_periods(30);

      crc_settle();
      if (WITH_DUT != 0) begin
        $display("crc_training: %0d training frames seen, %0d planned, %0d data frames checked", crc_training_frames -
                 seen_before, training, crc_frames - checked_before);
        if (crc_training_frames - seen_before != training)
          tb_log.error($sformatf("crc_training: %0d training frames seen, %0d planned", crc_training_frames - seen_before,
                                 training));
      end
      crc_require("crc_training: data frames checked", crc_frames - checked_before, 150);
    endtask

    // The field disabled: at a valid start, then off a half word across
    // another field, then outside the enabled links, each accepted, and on
    // again at a new half word
    task test_crc_disabled();
      mt_tb_config next;
      int          kinds [$];
      int          other;
      int          disabled_before;
      int          checked_before;
      crc_bring_up();
      next = new();
      crc_settle();
      disabled_before = crc_disabled_frames;
      checked_before = crc_frames;

      for (int step = 0; step < 4; step++) begin
        next.copy_from(shadow);
        case (step)
          0: next.field_enable[`MT_FIELD_CRC] = 1'b0;
          1: begin
            kinds.delete();
            for (int k = 0; k < `MT_FIELDS; k++) if (k != `MT_FIELD_CRC && next.field_enable[k]) kinds.push_back(k);
            other = kinds[rng.range(0, kinds.size() - 1)];
            do next.field_start[`MT_FIELD_CRC] = next.field_start[other] + rng.range(0, next.field_width(other) - 1);
            while (next.field_start[`MT_FIELD_CRC] % CRC_ALIGN == 0);
          end
          2: next.field_start[`MT_FIELD_CRC] = rng.range(`MT_LINK_W * next.out_links, (1 << `MT_START_W) - 1);
          default: crc_any_table(next, rng.range(1, MAX_LINKS));
        endcase
        $display("crc_disabled: step %0d, CRC at bit %0d of %0d links, %s", step, next.field_start[`MT_FIELD_CRC],
                 next.out_links, next.field_enable[`MT_FIELD_CRC] ? "enabled" : "disabled");
        write_settings(next);
        shadow.copy_from(next);
        read_expect(`MT_REG_CHECK_STATUS, 8'h00, $sformatf("CHECK_STATUS at step %0d", step));
        crc_weights(next);
        crc_commit(next, rng.range(250, 350));
        expect_committed($sformatf("step %0d", step));
        crc_cells();
        wait_periods(100);
      end
      crc_settle();
      crc_require("crc_disabled: frames with the field disabled", crc_disabled_frames - disabled_before, 250);
      crc_require("crc_disabled: frames with the field enabled", crc_frames - checked_before, 90);
    endtask

    // Half words of the enabled links that no other enabled field touches,
    // but the one at `skip`
    function void crc_free_starts(mt_tb_config layout, int links, ref int starts [$], input int skip = -1);
      bit taken;
      starts.delete();
      for (int s = 0; s + CRC_ALIGN <= `MT_LINK_W * links; s += CRC_ALIGN) begin
        taken = s == skip;
        for (int k = 0; k < `MT_FIELDS; k++)
          if (k != `MT_FIELD_CRC && layout.field_enable[k] && layout.field_start[k] < s + CRC_ALIGN &&
              s < layout.field_end(k))
            taken = 1'b1;
        if (!taken) starts.push_back(s);
      end
    endfunction

    // Fewest links that hold every enabled field where it starts
    function int crc_links_needed(mt_tb_config layout);
      int end_bit;
      end_bit = 1;
      for (int k = 0; k < `MT_FIELDS; k++)
        if (layout.field_enable[k] && layout.field_end(k) > end_bit) end_bit = layout.field_end(k);
      return (end_bit + `MT_LINK_W - 1) / `MT_LINK_W;
    endfunction

    // Commits under traffic that move the field alone, change OUT_LINKS
    // alone, do both with a new table, or turn the field off and on, now and
    // then with an output link reset on the target crossing
    task test_crc_commits();
      mt_tb_config next;
      int          starts [$];
      int          kind;
      int          least;
      int          moves;
      int          link_changes;
      crc_bring_up(FIELD_TAG);
      next = new();
      moves = 0;
      link_changes = 0;
      for (int step = 0; step < 14; step++) begin
        next.copy_from(shadow);
        kind = (step < 2) ? 2 * step : rng.range(0, 4);
        case (kind)
          0, 1: begin
            // the field moves, the rest of the table stays
            next.field_enable[`MT_FIELD_CRC] = 1'b1;
            crc_free_starts(next, next.out_links, starts, shadow.field_enable[`MT_FIELD_CRC] ?
                            shadow.field_start[`MT_FIELD_CRC] : -1);
            if (starts.size() == 0 && next.out_links < MAX_LINKS) begin
              next.out_links++;
              crc_free_starts(next, next.out_links, starts, next.field_start[`MT_FIELD_CRC]);
            end
            if (starts.size() == 0) crc_any_table(next, MAX_LINKS, -1, FIELD_TAG);
            else next.field_start[`MT_FIELD_CRC] = starts[rng.range(0, starts.size() - 1)];
            moves++;
          end
          2: begin
            // OUT_LINKS alone, up or down as far as the fields allow
            least = crc_links_needed(next);
            if (least == MAX_LINKS && next.out_links == MAX_LINKS) begin
              crc_any_table(next, rng.range(crc_least_links(FIELD_TAG), MAX_LINKS - 1), -1, FIELD_TAG);
            end else begin
              do next.out_links = rng.range(least, MAX_LINKS);
              while (next.out_links == shadow.out_links);
            end
          end
          3: begin
            // a new table over other links, the field moved with it
            crc_any_table(next, rng.range(crc_least_links(FIELD_TAG), MAX_LINKS), -1, FIELD_TAG);
            moves++;
          end
          default: next.field_enable[`MT_FIELD_CRC] = !next.field_enable[`MT_FIELD_CRC];
        endcase
        // A field turned on again may lie past links that shrank while it was off
        if (next.check_status(MAX_LINKS) != 8'h00)
          crc_any_table(next, rng.range(crc_least_links(FIELD_TAG), MAX_LINKS), -1, FIELD_TAG);
        if (next.out_links != shadow.out_links) link_changes++;
        $display("crc_commits: step %0d, mode %0d over %0d links, CRC %s at bit %0d", step, next.mode, next.out_links,
                 next.field_enable[`MT_FIELD_CRC] ? "on" : "off", next.field_start[`MT_FIELD_CRC]);
        crc_weights(next);
        crc_commit(next, rng.range(250, 350), rng.chance(30));
        expect_committed($sformatf("step %0d", step));
        crc_cells();
        wait_periods(rng.range(40, 120));
      end
      $display("crc_commits: %0d moves of the field, %0d changes of OUT_LINKS", moves, link_changes);
      if (moves == 0 || link_changes == 0) tb_log.error("crc_commits: the field never moved or OUT_LINKS never changed");
      crc_settle();
      crc_require("crc_commits: data frames checked", crc_frames, 500);
    endtask

    // One refused table: written, CHECK_STATUS read against the test's own
    // table check and the model, committed and rejected, then the good CRC
    // entry written back
    task crc_refuse(mt_tb_config good, mt_tb_config bad, bit [7:0] check, string what);
      if (bad.check_status(MAX_LINKS) != check)
        $fatal(1, "crc_refused: %s gives CHECK_STATUS %02h by the table check, not %02h", what,
               bad.check_status(MAX_LINKS), check);
      write_block(bad, `MT_REG_CRC_FIELD, `MT_REG_CRC_FIELD + 1);
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, check, what);
      commit_and_wait(1'b0, 250);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, what);
      write_block(good, `MT_REG_CRC_FIELD, `MT_REG_CRC_FIELD + 1);
      shadow.copy_from(good);
      wait_periods(20);
    endtask

    // Refused moves of the CRC field: over another field, past the enabled
    // links, off a half word, and off a half word across another field. The
    // frames keep the CRC where it was, and a valid move is committed last.
    task test_crc_refused();
      mt_tb_config good;
      mt_tb_config bad;
      int          kinds [$];
      int          other;
      int          starts [$];
      int          free_start;
      crc_bring_up();
      good = new();
      good.copy_from(shadow);

      // a table with two free half words in a row beside the CRC field
      free_start = -1;
      for (int tries = 0; tries < 200 && free_start < 0; tries++) begin
        crc_any_table(good, rng.range(2, MAX_LINKS));
        crc_free_starts(good, good.out_links, starts, good.field_start[`MT_FIELD_CRC]);
        for (int i = 0; i + 1 < starts.size() && free_start < 0; i++)
          if (starts[i+1] == starts[i] + CRC_ALIGN) free_start = starts[i];
      end
      if (free_start < 0) $fatal(1, "crc_refused: no table with two free half words in a row");
      crc_weights(good);
      crc_commit(good);
      expect_committed("table with free half words");
      crc_cells();
      wait_periods(30);
      bad = new();

      // over another enabled field, on a half word
      kinds.delete();
      for (int k = 0; k < `MT_FIELDS; k++) if (k != `MT_FIELD_CRC && good.field_enable[k]) kinds.push_back(k);
      other = kinds[rng.range(0, kinds.size() - 1)];
      bad.copy_from(good);
      bad.field_start[`MT_FIELD_CRC] = CRC_ALIGN * ((good.field_start[other] + rng.range(0, good.field_width(other) - 1)) /
                                                    CRC_ALIGN);
      crc_refuse(good, bad, 8'h01 << `MT_CHECK_OVERLAP, $sformatf("CRC at bit %0d over field %0d",
                                                                bad.field_start[`MT_FIELD_CRC], other));

      // past the enabled links, every half word there reaches the end of a link
      bad.copy_from(good);
      bad.field_start[`MT_FIELD_CRC] = CRC_ALIGN * rng.range(2 * bad.out_links, ((1 << `MT_START_W) - CRC_ALIGN) / CRC_ALIGN);
      crc_refuse(good, bad, 8'h01 << `MT_CHECK_OUTSIDE, $sformatf("CRC at bit %0d past %0d links",
                                                                bad.field_start[`MT_FIELD_CRC], bad.out_links));

      // off a half word, in free bits
      bad.copy_from(good);
      bad.field_start[`MT_FIELD_CRC] = free_start + rng.range(1, CRC_ALIGN - 1);
      crc_refuse(good, bad, 8'h01 << `MT_CHECK_CRC_START, $sformatf("CRC at bit %0d", bad.field_start[`MT_FIELD_CRC]));

      // off a half word and over another field
      bad.copy_from(good);
      do bad.field_start[`MT_FIELD_CRC] = good.field_start[other] + rng.range(-CRC_ALIGN + 1, good.field_width(other) - 1);
      while (bad.field_start[`MT_FIELD_CRC] < 0 || bad.field_start[`MT_FIELD_CRC] % CRC_ALIGN == 0 ||
             bad.field_start[`MT_FIELD_CRC] + CRC_ALIGN > `MT_LINK_W * bad.out_links);
      crc_refuse(good, bad, (8'h01 << `MT_CHECK_OVERLAP) | (8'h01 << `MT_CHECK_CRC_START),
                 $sformatf("CRC at bit %0d over field %0d", bad.field_start[`MT_FIELD_CRC], other));

      // a valid move is taken
      read_expect(`MT_REG_CHECK_STATUS, 8'h00, "good CRC entry written back");
      bad.copy_from(good);
      bad.field_start[`MT_FIELD_CRC] = free_start;
      crc_commit(bad);
      expect_committed($sformatf("CRC moved to bit %0d", free_start));
      wait_periods(60);
      crc_settle();
      crc_require("crc_refused: frames with the CRC where it was", crc_count_at(good.field_start[`MT_FIELD_CRC]), 400);
      crc_require("crc_refused: frames with the CRC moved", crc_count_at(free_start), 50);
    endtask

    // 20,000 crossings or more with the CRC field on, in four parts, each
    // after a commit of a new table, and a link lost and found in each part.
    // There are no training frames, whose tag bits the latency check would read.
    task test_crc_long();
      mt_tb_config next;
      int          dead;
      int          checked_before;
      u_source.bc0_at_wrap = 1'b1;
      crc_bring_up(FIELD_TAG);
      crc_settle();
      checked_before = crc_frames;
      latency_reset();
      latency_from = cycle;
      next = new();
      for (int part = 0; part < 4; part++) begin
        if (part > 0) begin
          next.copy_from(shadow);
          crc_any_table(next, rng.range(1, MAX_LINKS), -1, FIELD_TAG);
          crc_weights(next);
          crc_commit(next, 300);
          expect_committed($sformatf("part %0d, mode %0d with the CRC at bit %0d of %0d links", part, next.mode,
                                     next.field_start[`MT_FIELD_CRC], next.out_links));
        end
        crc_cells();
        wait_periods(2500);
        dead = rng.range(0, `MT_IN_LINKS - 1);
        u_source.link_state[dead] = rng.chance(50) ? LINK_DEAD_ZERO : LINK_DEAD_RANDOM;
        wait_periods(300);
        u_source.link_state[dead] = LINK_ALIVE;
        wait_periods(2300);
      end
      report_latency("over the CRC run");
      if (WITH_DUT != 0 && latency_count < 20000)
        tb_log.error($sformatf("latency measured on %0d frames, fewer than 20000", latency_count));
      crc_settle();
      crc_require("crc_long: data frames checked", crc_frames - checked_before, 20000);
    endtask

    // A short walk for the netlist runs: the frame CRC and the upset report
    // on from the first commit after reset, then every mode the build
    // carries once. No weights are written after bring-up, so a mode of the
    // other topology reads the weights as they are. With no upset, every data
    // frame from the first commit on carries a report of 0 under its CRC.
    task test_report_modes();
      mt_tb_config         next;
      int                  modes [$];
      int                  order [$];
      bit [`MT_FIELDS-1:0] keep;
      keep = FIELD_MODE | FIELD_CRC | FIELD_REPORT;
      crc_modes_at(MAX_LINKS, modes, keep);
      crc_bring_up(keep);
      start_mode_watch();
      foreach (modes[i]) order.insert(rng.range(0, order.size()), modes[i]);
      next = new();
      foreach (order[i]) begin
        next.copy_from(shadow);
        next.bc_n = fit_bc_n(rng.range(1, 16));
        draw_any_table(next, order[i], keep);
        commit_table(next, rng.range(250, 300));
        expect_committed($sformatf("mode %0d with the report at bit %0d and the CRC at bit %0d", order[i],
                                   next.field_start[`MT_FIELD_REPORT], next.field_start[`MT_FIELD_CRC]));
        crc_cells();
        wait_periods(60);
      end
      report_modes(modes);
      crc_settle();
      foreach (modes[i])
        crc_require($sformatf("report_modes: frames in mode %0d", modes[i]), crc_frames_in_mode[modes[i]], 50);
    endtask

    task run_crc_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "crc_positions": test_crc_positions();
        "crc_out_links": test_crc_out_links();
        "crc_modes":     test_crc_modes();
        "crc_training":  test_crc_training();
        "crc_disabled":  test_crc_disabled();
        "crc_commits":   test_crc_commits();
        "crc_refused":   test_crc_refused();
        "crc_long":      test_crc_long();
        "report_modes":  test_report_modes();
        default:         found = 1'b0;
      endcase
    endtask
