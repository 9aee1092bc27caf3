// Encoder topology B (mode 5) tests, included inside mt_conc_tests

    // A mode-5 table at a latent width the build can carry beside the kept fields
    function void table_b(mt_tb_config next, bit [`MT_FIELDS-1:0] keep);
      int kept;
      int most;
      kept = 0;
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
        if (keep[k] || k == `MT_FIELD_MODE) kept += next.field_width(k);
      most = (32 * MAX_LINKS - kept) / `MT_LATENTS;
      if (most > `MT_LW_MAX) most = `MT_LW_MAX;
      next.latent_width = rng.range(`MT_LW_MIN, most);
      if (!next.draw_mode_table(rng, MAX_LINKS, keep | FIELD_MODE, `MT_MODE_ENCODER_B))
        $fatal(1, "no mode-5 table at latent width %0d fits %0d links", next.latent_width, MAX_LINKS);
    endfunction

    function mt_tb_config draw_config_b(bit [`MT_FIELDS-1:0] keep);
      mt_tb_config next;
      next = new();
      next.draw_datapath(rng);
      next.draw_weights_b(rng);
      next.draw_link_settings(rng);
      next.draw_frame_words(rng);
      table_b(next, keep);
      next.tag_offset = u_source.fe_delay;
      return next;
    endfunction

    // Start of a test in mode 5 with the configuration given
    task bring_up_b_with(mt_tb_config next);
      power_up();
      read_regs(`MT_REG_ID, 5);
      write_config(next);
      read_back(3);
      commit_and_wait(1'b1, 300);
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    task bring_up_b(bit [`MT_FIELDS-1:0] keep = '0);
      bring_up_b_with(draw_config_b(keep));
    endtask

    // The weight bytes, and the convolution shifts when asked
    task write_weights(mt_tb_config next, bit with_shifts = 1'b1);
      write_block(next, `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_WEIGHT_BASE + `MT_CONV_WEIGHTS / 4 - 1);
      write_block(next, `MT_REG_DENSE_WEIGHT_BASE, `MT_REG_DENSE_WEIGHT_BASE + `MT_DENSE_WEIGHTS / 4 - 1);
      if (with_shifts) write_block(next, `MT_REG_CONV_SHIFT_BASE, `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1);
    endtask

    function void draw_weights_a(mt_tb_config next);
      foreach (next.conv_weight[i]) next.conv_weight[i] = rng.next() & 3;
      foreach (next.dense_weight[i]) next.dense_weight[i] = rng.next() & 3;
      foreach (next.conv_shift[i]) next.conv_shift[i] = rng.range(0, 4);
    endfunction

    // Steps of the specification, for the crossings whose result the tests
    // work out themselves
    function int spec_fraction(longint energy, longint sum);
      int     top;
      int     cut_shift;
      int     shift;
      longint recip;
      longint value;
      if (sum == 0) return 0;
      top = 0;
      for (int b = 0; b < 40; b++) if (sum[b]) top = b;
      recip = (longint'(1) << (top + `MT_RECIP_FRAC)) / sum;
      cut_shift = (top > `MT_CUT_W - 1) ? top - (`MT_CUT_W - 1) : 0;
      shift = top - cut_shift + 4;
      value = ((energy >> cut_shift) * recip + (longint'(1) << (shift - 1))) >> shift;
      return (value > 255) ? 255 : int'(value);
    endfunction

    function longint acc_clamp(longint value);
      longint limit;
      limit = longint'(1) << (ACC_W - 1);
      if (value > limit - 1) return limit - 1;
      if (value < -limit) return -limit;
      return value;
    endfunction

    // ReLU, shift with round half up, saturation
    function int shift_saturate(longint value, int shift, int most);
      if (value < 0) value = 0;
      if (shift > 0) value = (value + (longint'(1) << (shift - 1))) >> shift;
      return (value > most) ? most : int'(value);
    endfunction

    function void fractions_of(mt_tb_config layout, bit [6:0] codes [`MT_CELLS], output int fraction [`MT_CELLS],
                               output longint sum);
      longint energy [`MT_CELLS];
      sum = 0;
      foreach (energy[i]) begin
        energy[i] = layout.link_enable[i/`MT_CELLS_PER_LINK] ? mt_cell_source::energy(codes[i], layout.gain[i]) : 0;
        sum += energy[i];
      end
      foreach (fraction[i]) fraction[i] = spec_fraction(energy[i], sum);
    endfunction

    function void latents_b(mt_tb_config layout, int fraction [`MT_CELLS], output int latents [`MT_LATENTS]);
      int     act [`MT_ACTS_B];
      int     row;
      int     col;
      longint total;
      for (int f = 0; f < `MT_FILTERS_B; f++) begin
        for (int orow = 0; orow < 2; orow++) begin
          for (int ocol = 0; ocol < 2; ocol++) begin
            total = 0;
            for (int c = 0; c < `MT_PLANES; c++) begin
              for (int kr = 0; kr < `MT_KERNEL; kr++) begin
                for (int kq = 0; kq < `MT_KERNEL; kq++) begin
                  row = 2 * orow - 1 + kr;
                  col = 2 * ocol - 1 + kq;
                  if (row >= 0 && row < `MT_PLANE_DIM && col >= 0 && col < `MT_PLANE_DIM)
                    total += layout.weight_b(1'b0, ((3 * f + c) * 3 + kr) * 3 + kq) *
                             fraction[16 * c + `MT_PLANE_DIM * row + col];
                end
              end
            end
            act[4*f+2*orow+ocol] = shift_saturate(acc_clamp(total), layout.conv_shift[f], 255);
          end
        end
      end
      for (int j = 0; j < `MT_LATENTS; j++) begin
        total = 0;
        for (int a = 0; a < `MT_ACTS_B; a++) total += layout.weight_b(1'b1, `MT_ACTS_B * j + a) * act[a];
        latents[j] = shift_saturate(acc_clamp(total) * layout.dense_scale[j], layout.dense_shift[j],
                                    (1 << layout.latent_width) - 1);
      end
    endfunction

    // Frames
    function void latents_of(mt_tb_config layout, bit [FRAME_BITS-1:0] frame, output int latents [`MT_LATENTS]);
      int first;
      for (int j = 0; j < `MT_LATENTS; j++) begin
        latents[j] = 0;
        first = layout.field_start[`MT_FIELD_PAYLOAD] + j * layout.latent_width;
        for (int b = 0; b < layout.latent_width; b++) latents[j][b] = frame[first+b];
      end
    endfunction

    function string latent_text(int latents [`MT_LATENTS]);
      string text;
      text = "";
      foreach (latents[j]) text = {text, $sformatf(" %0d", latents[j])};
      return text;
    endfunction

    // Latents of the expected frames of `count` periods from `first` on,
    // against the values the test worked out
    function void check_latents(mt_tb_config layout, int latents [`MT_LATENTS], longint first, int count,
                                string what);
      bit [FRAME_BITS-1:0] frame;
      int                  seen [`MT_LATENTS];
      int                  wrong;
      if (WITH_DUT == 0) return;
      wrong = 0;
      for (longint n = first; n < first + count; n++) begin
        if (!tb_log.expected_at(u_source.phase0_of(n) + L, frame)) begin
          tb_log.error($sformatf("%s: no expected frame at cycle %0d", what, u_source.phase0_of(n) + L));
          continue;
        end
        latents_of(layout, frame, seen);
        if (seen != latents) begin
          wrong++;
          if (wrong == 1)
            tb_log.error($sformatf("%s: expected frame at cycle %0d has latents%s, the specification gives%s", what,
                                   u_source.phase0_of(n) + L, latent_text(seen), latent_text(latents)));
        end
      end
      $display("%s: %0d expected frames checked, latents%s, %0d differ", what, count, latent_text(latents), wrong);
    endfunction

    // Commit next, weights included, with every cell at its maximum code
    // around the target. The input is then the same on every crossing there, so
    // the frames before the target show the old reading alone and those from
    // it on the new reading alone. A crossing that mixed the two would stand out
    // from both, and the two readings must differ, or the check proves nothing.
    // Only the weights, the convolution shifts and MODE are written.
    task commit_checked(mt_tb_config next, string what, int ahead = 300, int around = 8);
      mt_tb_config         old_config;
      longint              target_period;
      longint              switch_at;
      bit [FRAME_BITS-1:0] frame;
      int                  latents [`MT_LATENTS];
      int                  old_latents [`MT_LATENTS];
      int                  new_latents [`MT_LATENTS];
      int                  mixed;
      old_config = new();
      old_config.copy_from(active);
      write_weights(next);
      if (next.mode != shadow.mode) write_reg(`MT_REG_MODE, 8'(next.mode));
      shadow.copy_from(next);
      commit(ahead, target_period);
      switch_at = u_source.phase0_of(target_period) + L;
      if (mode_watched) plan_mode(switch_at, next);
      if (cycle > u_source.phase0_of(target_period - around - 3))
        $fatal(1, "%s: armed too late to set the cells before crossing %0d", what, target_period - around);
      wait_cycle(u_source.phase0_of(target_period - around - 3));
      u_source.cells.kind = CELLS_MAX;

      if (WITH_DUT != 0) begin
        mixed = 0;
        for (int k = -around; k < around; k++) begin
          if (!tb_log.expected_at(switch_at + k * SLOT, frame)) begin
            tb_log.error($sformatf("%s: no expected frame at cycle %0d", what, switch_at + k * SLOT));
            continue;
          end
          latents_of((k < 0) ? old_config : next, frame, latents);
          if (k == -around) old_latents = latents;
          if (k == 0) new_latents = latents;
          if ((k < 0 && latents != old_latents) || (k >= 0 && latents != new_latents)) mixed++;
        end
        $display("%s: crossings before the target read%s, from it on%s", what, latent_text(old_latents),
                 latent_text(new_latents));
        if (mixed != 0)
          tb_log.error($sformatf("%s: %0d expected frames around the target match neither reading", what, mixed));
        if (old_config.latent_width == next.latent_width && old_latents == new_latents)
          tb_log.error($sformatf("%s: the old and the new configuration read the same latents", what));
      end

      wait_cycle(u_source.phase0_of(target_period + around + 1));
      u_source.cells.kind = CELLS_SHOWER;
      wait_cycle(switch_at + around * SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    function void report_mode_b();
      int modes [$];
      modes.push_back(`MT_MODE_ENCODER_B);
      report_modes(modes);
    endfunction

    // Tests

    task test_encoder_b_long();
      cell_kind_e kinds [5] = '{CELLS_SHOWER, CELLS_RANDOM, CELLS_SHOWER, CELLS_PEDESTAL, CELLS_MAX};
      u_source.bc0_at_wrap = 1'b1;
      bring_up_b(FIELD_TAG);
      start_mode_watch();
      latency_reset();
      latency_from = cycle;
      repeat (40) begin
        u_source.cells.kind = kinds[rng.range(0, 4)];
        wait_periods(500);
      end
      report_latency("over 20000 crossings in mode 5");
      if (WITH_DUT != 0 && latency_count < 20000)
        tb_log.error($sformatf("latency measured on %0d frames, fewer than 20000", latency_count));
      report_mode_b();
      read_back(2);
    endtask

    // Every cell at its maximum code, so every crossing has the same latents.
    // Weights are drawn again until some latents lie between zero and their
    // maximum, since all zero or all saturated would hide most of the sums.
    task test_encoder_b_max_code();
      mt_tb_config next;
      bit [6:0]    codes [`MT_CELLS];
      int          fraction [`MT_CELLS];
      int          latents [`MT_LATENTS];
      longint      sum;
      int          middle;
      next = draw_config_b(FIELD_SUM);
      foreach (codes[i]) codes[i] = 7'h7F;
      for (int tries = 0; tries < 50; tries++) begin
        next.draw_weights_b(rng, -4, 7);
        fractions_of(next, codes, fraction, sum);
        latents_b(next, fraction, latents);
        middle = 0;
        foreach (latents[j]) if (latents[j] > 0 && latents[j] < (1 << next.latent_width) - 1) middle++;
        if (middle >= 4) break;
      end
      if (middle < 4) $fatal(1, "no weights found that keep four latents between zero and their maximum");
      bring_up_b_with(next);
      start_mode_watch();
      fractions_of(active, codes, fraction, sum);
      latents_b(active, fraction, latents);
      sum_code_expected = sum_code(sum);
      u_source.cells.kind = CELLS_MAX;
      check_latents(active, latents, u_source.period_next() + 3, 150, "every cell at its maximum code");
      sum_from  = cycle + 3 * SLOT + L;
      sum_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(200);
      sum_until = cycle + L;
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(40);
      if (WITH_DUT != 0 && sum_frames == 0) tb_log.error("encoder_b_max_code: no frame with the module sum checked");
      report_mode_b();
    endtask

    task test_encoder_b_zero_sum();
      bring_up_b(FIELD_SUM | FIELD_FLAGS);
      start_mode_watch();
      u_source.cells.kind = CELLS_ZERO;
      zero_from  = cycle + 3 * SLOT + L;
      zero_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(200);
      zero_until = cycle + L;
      u_source.cells.kind = CELLS_PEDESTAL;
      wait_periods(60);
      if (WITH_DUT != 0 && zero_frames == 0) tb_log.error("encoder_b_zero_sum: no all-zero frame checked");
      report_mode_b();
    endtask

    // Lock flags are read only while no link can change its lock, since a link
    // fed random words may lock and lose it in any crossing.
    task test_encoder_b_link_loss();
      int dead;
      bring_up_b(FIELD_FLAGS);
      start_mode_watch();
      dead = rng.range(0, `MT_IN_LINKS - 1);
      wait_periods(40);
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(60);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      u_source.link_state[dead] = LINK_ALIVE;
      wait_periods(40);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      u_source.link_state[dead] = LINK_DEAD_RANDOM;
      wait_periods(60);
      u_source.link_state[dead] = LINK_ALIVE;
      wait_periods(40);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      report_mode_b();
    endtask

    task test_encoder_b_crossing_reset();
      u_source.bc0_at_wrap = 1'b1;
      bring_up_b(FIELD_TAG);
      start_mode_watch();
      wait_periods(30);
      u_source.fcmd_plan[u_source.period_next()+2+rng.range(0, 20)] = `MT_FCMD_CROSSING_RESET;
      wait_periods(60);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);
      u_source.cells.kind = CELLS_RANDOM;
      u_source.fcmd_plan[u_source.period_next()+2+rng.range(0, 20)] = `MT_FCMD_CROSSING_RESET;
      wait_periods(60);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);
      report_mode_b();
    endtask

    // New gains, then new weights, each committed under traffic
    task test_encoder_b_commit_live();
      mt_tb_config next;
      bring_up_b();
      start_mode_watch();
      u_source.cells.kind = CELLS_RANDOM;
      wait_periods(20);
      next = new();
      next.copy_from(shadow);
      foreach (next.gain[i]) next.gain[i] = rng.range(700, 1400);
      write_block(next, `MT_REG_GAIN_BASE, `MT_REG_GAIN_BASE + 2 * `MT_CELLS - 1);
      shadow.copy_from(next);
      commit_and_wait(1'b1, 300);
      expect_committed("new gains");
      wait_periods(60);

      next.copy_from(shadow);
      next.draw_weights_b(rng);
      foreach (next.dense_scale[j]) next.dense_scale[j] = rng.range(1, 15);
      write_block(next, `MT_REG_DENSE_SCALE_BASE, `MT_REG_DENSE_SCALE_BASE + `MT_LATENTS - 1);
      commit_checked(next, "new weights in mode 5");
      expect_committed("new weights");
      live_cells(100);
      report_mode_b();
    endtask

    // B to A and A to B, each with the new topology's weights in the same commit
    task test_encoder_b_topology_commits();
      mt_tb_config next;
      int          modes [$];
      bring_up_b();
      start_mode_watch();
      live_cells(40);
      next = new();
      next.copy_from(shadow);
      next.mode = `MT_MODE_ENCODER;
      draw_weights_a(next);
      commit_checked(next, "mode 5 to 0");
      expect_committed("mode 5 to 0");
      live_cells(60);

      next.copy_from(shadow);
      next.mode = `MT_MODE_ENCODER_B;
      next.draw_weights_b(rng);
      commit_checked(next, "mode 0 to 5");
      expect_committed("mode 0 to 5");
      live_cells(60);
      modes.push_back(`MT_MODE_ENCODER);
      modes.push_back(`MT_MODE_ENCODER_B);
      report_modes(modes);
    endtask

    // Into the threshold-sum mode and back to mode 5 with records queued. The
    // weights stay in place while mode 1 runs.
    task test_encoder_b_threshold_switch();
      mt_tb_config next;
      int          modes [$];
      start_threshold_watch();
      bring_up_b(FIELD_FLAGS);
      start_mode_watch();
      next = new();
      next.copy_from(shadow);
      write_thresholds(next);
      shadow.copy_from(next);
      wait_periods(20);

      // the queue is empty on entry, so the first frame takes nothing and is not flagged
      next.copy_from(shadow);
      draw_threshold_table(next, FIELD_MODE);
      write_settings(next);
      commit_planned(next, 1'b0, 1'b1, 1'b1, 300, 1'b0, 1.1);
      wait_periods(80);

      // the records queued are discarded and the first frame in mode 5 is flagged
      next.copy_from(shadow);
      table_b(next, FIELD_FLAGS);
      write_settings(next);
      commit_planned(next, 1'b1, 1'b0, 1'b1, 300, 1'b1);
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(80);

      modes.push_back(`MT_MODE_THRESHOLD);
      modes.push_back(`MT_MODE_ENCODER_B);
      report_modes(modes);
      report_stream("encoder_b_threshold_switch");
      check_planned();
    endtask

    // Commits the table check refuses (the design review's finding 12): the mode
    // field disabled in mode 5 and in mode 0, and P below 16 x LW in mode 5.
    // Frames stay in mode 5 throughout.
    task test_encoder_b_refused();
      mt_tb_config good;
      mt_tb_config bad;
      bring_up_b();
      start_mode_watch();
      good = new();
      good.copy_from(shadow);
      bad = new();

      bad.copy_from(good);
      bad.field_enable[`MT_FIELD_MODE] = 1'b0;
      write_block(bad, `MT_REG_FIELD_BASE, `MT_REG_PAYLOAD_CAP + 1);
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_PAYLOAD, "mode 5 without the mode field");
      commit_and_wait(1'b0, 300);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, "mode 5 without the mode field");

      bad.mode = `MT_MODE_ENCODER;
      write_reg(`MT_REG_MODE, 8'(bad.mode));
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_PAYLOAD, "mode 0 without the mode field");
      commit_and_wait(1'b0, 300);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, "mode 0 without the mode field");

      bad.copy_from(good);
      bad.payload_cap = `MT_LATENTS * good.latent_width - rng.range(1, 8);
      write_block(bad, `MT_REG_FIELD_BASE, `MT_REG_PAYLOAD_CAP + 1);
      write_reg(`MT_REG_MODE, 8'(bad.mode));
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_PAYLOAD, "P below 16 x LW in mode 5");
      commit_and_wait(1'b0, 300);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, "P below 16 x LW in mode 5");

      // valid again, with a new header to show the commit
      good.header = rng.next();
      write_block(good, `MT_REG_FIELD_BASE, `MT_REG_PAYLOAD_CAP + 1);
      write_reg(`MT_REG_HEADER, good.header);
      shadow.copy_from(good);
      read_expect(`MT_REG_CHECK_STATUS, 8'h00, "valid mode-5 table");
      commit_and_wait(1'b1, 300);
      expect_committed("valid mode-5 table");
      wait_periods(40);
      report_mode_b();
    endtask

    // Every weight -8, every weight +7, and the two alternating
    task test_encoder_b_weight_extremes();
      mt_tb_config next;
      int          pattern [3] = '{-8, 7, 0};
      next = draw_config_b('0);
      foreach (next.conv_shift[f]) next.conv_shift[f] = rng.range(2, 4);
      next.link_enable = 12'hFFF;
      for (int w = 0; w < `MT_CONV_WEIGHTS_B; w++) next.set_weight_b(1'b0, w, -8);
      for (int w = 0; w < `MT_DENSE_WEIGHTS_B; w++) next.set_weight_b(1'b1, w, -8);
      bring_up_b_with(next);
      start_mode_watch();
      foreach (pattern[p]) begin
        if (p > 0) begin
          next.copy_from(shadow);
          for (int w = 0; w < `MT_CONV_WEIGHTS_B; w++)
            next.set_weight_b(1'b0, w, (pattern[p] != 0) ? pattern[p] : (w % 2 == 0) ? -8 : 7);
          for (int w = 0; w < `MT_DENSE_WEIGHTS_B; w++)
            next.set_weight_b(1'b1, w, (pattern[p] != 0) ? pattern[p] : (w % 2 == 0) ? 7 : -8);
          write_weights(next, 1'b0);
          shadow.copy_from(next);
          commit_and_wait(1'b1, 300);
          expect_committed("weight extremes");
        end
        u_source.cells.kind = CELLS_SHOWER;
        wait_periods(50);
        u_source.cells.kind = CELLS_RANDOM;
        wait_periods(50);
        u_source.cells.kind = CELLS_MAX;
        wait_periods(30);
        u_source.cells.kind = CELLS_SHOWER;
      end
      report_mode_b();
    endtask

    // The design review's finding 11: a fraction of 255 on a tap of weight -8.
    // Only one cell has a gain, so it carries the whole module sum and its
    // fraction saturates at 255. The cell sits at row 1 and column 1 of its
    // plane, inside all four windows of every filter. Filter 0 has -8 on every
    // tap, filter 1 has +7, so its four activations are 255, and the dense
    // weights put -8 on one of those and +7 on the other three, which keeps the
    // dense sums above zero and so shows the product -8 x 255 in the latents.
    // All 27 fractions of a window at 255 cannot be reached here, because the
    // fractions of a crossing add up to about 256, so that case is left to the
    // unit tests of the convolution.
    task test_encoder_b_full_fraction();
      mt_tb_config next;
      bit [6:0]    codes [`MT_CELLS];
      int          fraction [`MT_CELLS];
      int          latents [`MT_LATENTS];
      longint      sum;
      int          hot_cell;
      int          plane;
      int          biggest;
      next = draw_config_b(FIELD_SUM);
      plane = rng.range(0, `MT_PLANES - 1);
      hot_cell = 16 * plane + `MT_PLANE_DIM + 1;
      next.link_enable = 12'hFFF;
      foreach (next.gain[i]) next.gain[i] = (i == hot_cell) ? rng.range(512, 2047) : 0;
      for (int k = 0; k < `MT_KERNEL * `MT_KERNEL; k++) begin
        next.set_weight_b(1'b0, (3 * 0 + plane) * 9 + k, -8);
        next.set_weight_b(1'b0, (3 * 1 + plane) * 9 + k, 7);
      end
      next.conv_shift[1] = 0;
      for (int j = 0; j < `MT_LATENTS; j++) begin
        next.set_weight_b(1'b1, `MT_ACTS_B * j + 4 + (j % 4), -8);
        for (int a = 4; a < 8; a++) if (a != 4 + (j % 4)) next.set_weight_b(1'b1, `MT_ACTS_B * j + a, 7);
        for (int a = 8; a < `MT_ACTS_B; a++) next.set_weight_b(1'b1, `MT_ACTS_B * j + a, rng.range(0, 7));
        next.dense_scale[j] = rng.range(1, 3);
      end

      // the smallest dense shift that leaves every latent below its maximum
      foreach (codes[i]) codes[i] = 7'h7F;
      fractions_of(next, codes, fraction, sum);
      if (fraction[hot_cell] != 255) $fatal(1, "cell %0d has fraction %0d, not 255", hot_cell, fraction[hot_cell]);
      for (int shift = 0; shift < 16; shift++) begin
        foreach (next.dense_shift[j]) next.dense_shift[j] = shift;
        latents_b(next, fraction, latents);
        biggest = 0;
        foreach (latents[j]) if (latents[j] > biggest) biggest = latents[j];
        if (biggest < (1 << next.latent_width) - 1) break;
      end
      bring_up_b_with(next);
      start_mode_watch();

      fractions_of(active, codes, fraction, sum);
      latents_b(active, fraction, latents);
      sum_code_expected = sum_code(sum);
      u_source.cells.kind = CELLS_MAX;
      check_latents(active, latents, u_source.period_next() + 3, 60, "one cell at fraction 255");
      sum_from  = cycle + 3 * SLOT + L;
      sum_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(80);
      sum_until = cycle + L;
      live_cells(150);
      report_mode_b();
    endtask

    // Every cell at its maximum code with equal gains and every weight +7:
    // each window holds 12 cells or more, so every activation is 255 and every
    // dense sum is 16 x 7 x 255 = 28,560, which ACC_W 14 clamps to 8,191. The
    // dense shift is chosen so that the clamped and the unclamped sum give
    // different latents.
    task test_encoder_b_clamp();
      mt_tb_config next;
      bit [6:0]    codes [`MT_CELLS];
      int          fraction [`MT_CELLS];
      int          latents [`MT_LATENTS];
      longint      sum;
      int          shift;
      longint      limit;
      longint      full;
      next = draw_config_b(FIELD_SUM);
      next.link_enable = 12'hFFF;
      foreach (next.gain[i]) next.gain[i] = 1024;
      for (int w = 0; w < `MT_CONV_WEIGHTS_B; w++) next.set_weight_b(1'b0, w, 7);
      for (int w = 0; w < `MT_DENSE_WEIGHTS_B; w++) next.set_weight_b(1'b1, w, 7);
      foreach (next.conv_shift[f]) next.conv_shift[f] = 0;
      full  = 16 * 7 * 255;
      limit = (longint'(1) << 13) - 1;
      shift = 0;
      while ((limit + (longint'(1) << shift)) >> (shift + 1) >= (1 << next.latent_width) - 1) shift++;
      foreach (next.dense_scale[j]) next.dense_scale[j] = 1;
      foreach (next.dense_shift[j]) next.dense_shift[j] = shift + 1;
      bring_up_b_with(next);
      start_mode_watch();

      foreach (codes[i]) codes[i] = 7'h7F;
      fractions_of(active, codes, fraction, sum);
      latents_b(active, fraction, latents);
      $display("ACC_W %0d: dense sums of %0d give latents%s", ACC_W, acc_clamp(full), latent_text(latents));
      if (latents[0] != shift_saturate(acc_clamp(full), shift + 1, (1 << active.latent_width) - 1))
        $fatal(1, "the activations are not all 255");
      if (ACC_W < 16 && latents[0] == shift_saturate(full, shift + 1, (1 << active.latent_width) - 1))
        $fatal(1, "the clamp does not show in the latents");
      sum_code_expected = sum_code(sum);
      u_source.cells.kind = CELLS_MAX;
      check_latents(active, latents, u_source.period_next() + 3, 60, "dense sums at the clamp");
      sum_from  = cycle + 3 * SLOT + L;
      sum_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(80);
      sum_until = cycle + L;
      live_cells(150);
      report_mode_b();
    endtask

    task run_encoder_b_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "encoder_b_long":              test_encoder_b_long();
        "encoder_b_max_code":          test_encoder_b_max_code();
        "encoder_b_zero_sum":          test_encoder_b_zero_sum();
        "encoder_b_link_loss":         test_encoder_b_link_loss();
        "encoder_b_crossing_reset":    test_encoder_b_crossing_reset();
        "encoder_b_commit_live":       test_encoder_b_commit_live();
        "encoder_b_topology_commits":  test_encoder_b_topology_commits();
        "encoder_b_threshold_switch":  test_encoder_b_threshold_switch();
        "encoder_b_refused":           test_encoder_b_refused();
        "encoder_b_weight_extremes":   test_encoder_b_weight_extremes();
        "encoder_b_full_fraction":     test_encoder_b_full_fraction();
        "encoder_b_clamp":             test_encoder_b_clamp();
        default:                       found = 1'b0;
      endcase
    endtask
