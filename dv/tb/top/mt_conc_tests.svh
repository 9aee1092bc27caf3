// Test sequences of mt_conc_tb, included inside the module

  // Methods of a class are not inlined by Verilator, which keeps its build small.
  class mt_conc_tests;

    // Waiting
    task wait_cycle(longint at);
      while (cycle < at) @(negedge clk);
    endtask

    task wait_periods(int count);
      wait_cycle(cycle + SLOT * count);
    endtask

    // Register access: the request is seen done at a rising edge, and the test
    // goes on from the falling edge after it.
    task i2c(mt_i2c_request request);
      u_i2c.requests.push_back(request);
      while (!request.done) @(posedge clk);
      @(negedge clk);
    endtask

    task read_regs(int address, int count, longint start_at = -1);
      mt_i2c_request request;
      request = new(I2C_READ, address, count);
      request.start_at = start_at;
      i2c(request);
    endtask

    task write_bytes(int address, bit [7:0] data [$], longint last_rise_at = -1);
      mt_i2c_request request;
      request = new(I2C_WRITE, address);
      request.data = data;
      request.last_rise_at = last_rise_at;
      i2c(request);
    endtask

    task write_reg(int address, bit [7:0] value, longint last_rise_at = -1);
      bit [7:0] data [$];
      data.push_back(value);
      write_bytes(address, data, last_rise_at);
    endtask

    // Unused bits get random junk now and then, since writes must ignore them.
    // A block that is not sent still draws its junk, so that the rest of the
    // test draws what it would have drawn after a write.
    task write_block(mt_tb_config source, int first, int last, bit send = 1'b1);
      bit [7:0] data [$];
      bit [7:0] value;
      bit [7:0] used;
      for (int address = first; address <= last; address++) begin
        void'(source.reg_byte(address, value, used));
        if (rng.chance(30)) value |= 8'(rng.next()) & ~used;
        data.push_back(value);
      end
      if (send) write_bytes(first, data);
    endtask

    // Without encoder, the weights, shifts and scales are drawn as before but
    // stay at reset in the block and in the testbench's copy.
    task write_datapath(mt_tb_config next, bit encoder = 1'b1);
      write_block(next, `MT_REG_GAIN_BASE, `MT_REG_GAIN_BASE + 2 * `MT_CELLS - 1);
      write_block(next, `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1, encoder);
      write_block(next, `MT_REG_DENSE_WEIGHT_BASE, `MT_REG_DENSE_SHIFT_BASE + `MT_LATENTS - 1, encoder);
      if (!encoder) next.clear_encoder();
    endtask

    // AUTO_MAX_CELLS goes with the field table only when it changes, so that
    // the tests of the other modes keep their stimulus. The CRC and upset
    // report entries are written on their own for the same reason,
    // and because the automatic mode tests keep AUTO_MAX_CELLS apart from the
    // shadow copy.
    task write_settings(mt_tb_config next);
      write_block(next, `MT_REG_MODE, `MT_REG_TRAIN_WORD + 3);
      write_block(next, `MT_REG_FIELD_BASE, (next.auto_max_cells != shadow.auto_max_cells) ?
                  `MT_REG_AUTO_MAX_CELLS : `MT_REG_PAYLOAD_CAP + 1);
      if (next.field_start[`MT_FIELD_CRC] != shadow.field_start[`MT_FIELD_CRC] ||
          next.field_enable[`MT_FIELD_CRC] != shadow.field_enable[`MT_FIELD_CRC])
        write_block(next, `MT_REG_CRC_FIELD, `MT_REG_CRC_FIELD + 1);
      if (next.field_start[`MT_FIELD_REPORT] != shadow.field_start[`MT_FIELD_REPORT] ||
          next.field_enable[`MT_FIELD_REPORT] != shadow.field_enable[`MT_FIELD_REPORT])
        write_block(next, `MT_REG_REPORT_FIELD, `MT_REG_REPORT_FIELD + 1);
    endtask

    task write_config(mt_tb_config next, bit encoder = 1'b1);
      for (int i = 0; i < 4; i++) next.threshold[i] = rng.range(0, 4095);
      write_settings(next);
      write_datapath(next, encoder);
      write_block(next, `MT_REG_THRESH_BASE, `MT_REG_THRESH_BASE + 7);
      shadow.copy_from(next);
    endtask

    task read_back(int count);
      int first [5] = '{`MT_REG_MODE, `MT_REG_FIELD_BASE, `MT_REG_GAIN_BASE, `MT_REG_CONV_WEIGHT_BASE,
                        `MT_REG_DENSE_WEIGHT_BASE};
      int size  [5] = '{20, 22, 96, 72, 160};
      int pick;
      repeat (count) begin
        pick = rng.range(0, 4);
        read_regs(first[pick] + rng.range(0, size[pick] - 3), rng.range(1, 3));
      end
    endtask

    task read_counters();
      read_regs(`MT_REG_STROBE_ERR_COUNT, 6);
      read_regs(`MT_REG_LINK_LOCKED_LO, 4);
    endtask

    // Commit
    task arm(int target);
      bit [7:0] data [$];
      data.push_back(8'(target));
      data.push_back(8'(target >> 8) | (rng.chance(30) ? 8'(rng.next()) & 8'hF0 : 8'h00));
      write_bytes(`MT_REG_COMMIT_TARGET_LO, data);
      write_reg(`MT_REG_COMMIT_CTRL, (8'h01 << `MT_COMMIT_ARM) | (rng.chance(30) ? 8'(rng.next()) & 8'hFC : 8'h00));
    endtask

    // Arm a commit of the shadow `ahead` crossings from now
    task commit(int ahead, output longint target_period);
      int target;
      target = (u_source.crossing_next() + ahead) % CROSSINGS;
      target_period = u_source.period_of_crossing(target);
      arm(target);
      if (cycle + 4 * SLOT > u_source.phase0_of(target_period))
        $fatal(1, "commit to crossing %0d armed too late", target);
    endtask

    // The active copy from the frame at cycle `from` on, for the tests' own
    // checks and for the CRC monitor
    function void activate(longint from, mt_tb_config layout);
      bit [7:0] status;
      status = layout.check_status(MAX_LINKS);
      if (status != 8'h00)
        tb_log.error($sformatf("the table taken as active from cycle %0d fails the table check (CHECK_STATUS %02h)",
                               from, status));
      active.copy_from(layout);
      crc_table(from, layout);
    endfunction

    task commit_and_wait(bit applies = 1'b1, int ahead = 400);
      longint target_period;
      commit(ahead, target_period);
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      if (applies) activate(u_source.phase0_of(target_period) + L, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // Short bring-up (+lean_bring_up): a case that never runs the encoder
    // leaves its weights at reset. Without the option every case writes the
    // whole configuration, so that the cycles of the upset runs stay put.
    bit lean_bring_up = $test$plusargs("lean_bring_up");

    // Start of every test
    task power_up();
      longint release_at;
      release_at = rng.range(6, 24);
      reset_to = release_at;
      u_source.plan_reset(0, release_at);
      tb_log.stim($sformatf("reset 0 %0d", release_at));
      u_source.start(release_at + 2 + rng.range(0, 30));
      u_source.fcmd_plan[3] = `MT_FCMD_CROSSING_RESET;
      wait_cycle(release_at);
      rst_n = 1'b1;
      wait_periods(6);
    endtask

    task bring_up(bit [`MT_FIELDS-1:0] keep = '0);
      mt_tb_config next;
      power_up();
      read_regs(`MT_REG_ID, 5);
      next = new();
      next.draw(rng, MAX_LINKS, keep);
      next.tag_offset = u_source.fe_delay;
      write_config(next);
      read_back(3);
      commit_and_wait();
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    task reset_block(longint c0, longint c1);
      reset_from = c0;
      reset_to = c1;
      u_source.plan_reset(c0, c1);
      wait_cycle(c0);
      rst_n = 1'b0;
      tb_log.stim($sformatf("reset %0d %0d", c0, c1));
      wait_cycle(c1);
      rst_n = 1'b1;
    endtask

    function void report_latency(string what);
      if (WITH_DUT == 0) return;
      if (latency_count == 0) begin
        tb_log.error($sformatf("latency %s: no frame to measure on", what));
        return;
      end
      $display("latency %s: %0d frames, %0d to %0d cycles from strobe to frame", what, latency_count, latency_min,
               latency_max);
      if (latency_min != L || latency_max != L)
        tb_log.error($sformatf("latency %s: %0d to %0d cycles, not %0d", what, latency_min, latency_max, L));
    endfunction

    task end_run();
      longint last;
      read_regs(`MT_REG_COMMIT_STATUS, 2);
      read_counters();
      wait_periods(8);
      last = cycle;
      @(posedge clk);
      if (WITH_DUT != 0) crc_finish();
      tb_log.finish(last);
      if (tb_log.errors == 0) begin
        $display("TB RESULT PASS test %s seed %0d: %0d records, %0d frames and %0d reads checked", test_name, seed,
                 tb_log.records, tb_log.frames_checked, tb_log.reads_checked);
      end else begin
        $display("TB RESULT FAIL test %s seed %0d: %0d errors, first: %s", test_name, seed, tb_log.errors,
                 tb_log.first_error);
        $error("test %s failed", test_name);
      end
      $finish;
    endtask

    function int smallest_payload(int mode);
      case (mode)
        `MT_MODE_ENCODER:     return `MT_LATENTS * `MT_LW_MIN;
        `MT_MODE_ENCODER_B:   return `MT_LATENTS * `MT_LW_MIN;
        `MT_MODE_THRESHOLD:   return `MT_REC_EMPTY_W;
        `MT_MODE_BEST_CHOICE: return `MT_BC_PAIR_W * `MT_BC_N_MIN;
        `MT_MODE_STC:         return `MT_STC_PAYLOAD_W;
        `MT_MODE_AUTO:        return `MT_REC_EMPTY_W;
        `MT_MODE_AUTO_B:      return `MT_REC_EMPTY_W;
        default:              return `MT_RAW_PAYLOAD_W;
      endcase
    endfunction

    // Modes this build can carry. A mode is left out, with a line in the log,
    // when its smallest payload and the kept fields overflow the links (the
    // repeater below 11 links).
    function void usable_modes(ref int modes [$], input bit [`MT_FIELDS-1:0] keep, input int leave_out = -1);
      mt_tb_config sizes;
      int          bits;
      sizes = new();
      modes.delete();
      for (int m = 0; m < 8; m++) begin
        if (!MODES_COMMITTED[m] || m == leave_out) continue;
        bits = smallest_payload(m);
        for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
          if (keep[k] || (m == `MT_MODE_THRESHOLD && k == `MT_FIELD_POINTER) || (sends_latents(m) && k == `MT_FIELD_MODE) ||
              (is_automatic(m) && k == `MT_FIELD_FLAGS))
            bits += sizes.field_width(k);
        if (bits <= 32 * MAX_LINKS) begin
          modes.push_back(m);
        end else begin
          $display("mode %0d skipped: its smallest table takes %0d bits, %0d links carry %0d", m, bits, MAX_LINKS,
                   32 * MAX_LINKS);
        end
      end
    endfunction

    // Mode of every frame, against the commits the test has made
    longint      mode_from    [$];
    mt_tb_config mode_table   [$];
    int          mode_frames  [8];
    int          record_frames [8];
    bit          mode_watched = 1'b0;

    function void plan_mode(longint from, mt_tb_config layout);
      mt_tb_config copy;
      copy = new();
      copy.copy_from(layout);
      mode_from.push_back(from);
      mode_table.push_back(copy);
    endfunction

    task watch_modes();
      bit [FRAME_BITS-1:0] frame;
      int                  seen;
      forever begin
        @(negedge clk);
        if (m_link_strobe !== 1'b1 || (cycle >= reset_from && cycle <= reset_to + 1)) continue;
        // a frame that a test checks itself
        if (scoreboard_mask.exists(cycle)) continue;
        while (mode_from.size() > 1 && mode_from[1] <= cycle) begin
          void'(mode_from.pop_front());
          void'(mode_table.pop_front());
        end
        if (mode_from.size() == 0 || mode_from[0] > cycle) continue;
        frame = '0;
        frame[MAX_LINKS*32-1:0] = m_link_data;
        seen = mode_table[0].field_value(frame, `MT_FIELD_MODE);
        if (!mode_field_allowed(mode_table[0].mode, seen))
          tb_log.error($sformatf("frame at cycle %0d carries mode field %0d, which mode %0d does not send", cycle,
                                 seen, mode_table[0].mode));
        mode_frames[mode_table[0].mode]++;
        if (is_automatic(mode_table[0].mode) && seen == `MT_FRAME_MODE_RECORD) record_frames[mode_table[0].mode]++;
      end
    endtask

    task start_mode_watch();
      if (WITH_DUT == 0 || mode_watched) return;
      mode_watched = 1'b1;
      plan_mode(cycle, active);
      fork
        watch_modes();
      join_none
    endtask

    function void report_modes(int modes [$]);
      if (WITH_DUT == 0) return;
      foreach (modes[i]) begin
        if (is_automatic(modes[i]))
          $display("mode %0d: %0d frames, %0d of them record frames", modes[i], mode_frames[modes[i]],
                   record_frames[modes[i]]);
        else
          $display("mode %0d: %0d frames", modes[i], mode_frames[modes[i]]);
        if (mode_frames[modes[i]] == 0) tb_log.error($sformatf("no frame seen in mode %0d", modes[i]));
      end
    endfunction

    // Commit a new table and mode while traffic runs. The module sum check
    // pauses from the target frame until the testbench's own copy of the
    // active table follows, since the field may move.
    task commit_table(mt_tb_config next, int ahead = 400);
      longint target_period;
      longint switch_at;
      write_settings(next);
      shadow.copy_from(next);
      commit(ahead, target_period);
      switch_at = u_source.phase0_of(target_period) + L;
      if (mode_watched) plan_mode(switch_at, next);
      if (sum_from >= 0 && sum_until > switch_at) sum_until = switch_at;
      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      if (sum_from >= 0 && sum_until == switch_at) begin
        sum_from  = cycle;
        sum_until = 64'h7FFF_FFFF_FFFF;
      end
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // Largest N whose payload fits the build beside the crossing tag and mode
    function int fit_bc_n(int count);
      int most;
      most = (32 * MAX_LINKS - `MT_CNUM_W - `MT_MODE_W) / `MT_BC_PAIR_W;
      return (count < most) ? count : most;
    endfunction

    // AUTO_MAX_CELLS and LATENT_WIDTH of a table in mode 6 or 7, within the
    // room that the links leave beside the kept fields: a limit of a few cells
    // most of the time, now and then the largest that fits
    function void draw_auto_limits(mt_tb_config next, bit [`MT_FIELDS-1:0] keep);
      int room;
      int most_cells;
      int most_width;
      room = 32 * MAX_LINKS;
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
        if (keep[k] || k == `MT_FIELD_MODE || k == `MT_FIELD_FLAGS) room -= next.field_width(k);
      most_cells = (room - `MT_REC_EMPTY_W) / `MT_ECODE_W;
      if (most_cells > `MT_CELLS) most_cells = `MT_CELLS;
      most_width = room / `MT_LATENTS;
      if (most_width > `MT_LW_MAX) most_width = `MT_LW_MAX;
      case (rng.range(0, 3))
        0:       next.auto_max_cells = rng.range(0, (most_cells < 3) ? most_cells : 3);
        1:       next.auto_max_cells = most_cells;
        default: next.auto_max_cells = rng.range(0, most_cells);
      endcase
      next.latent_width = rng.range(`MT_LW_MIN, most_width);
    endfunction

    // A threshold-sum draw can overflow a small build where a shorter P would
    // fit, so it is drawn again, and so are the limits of modes 6 and 7. The
    // other modes have one payload width and fail on every draw.
    task draw_mode(mt_tb_config next, int mode, bit [`MT_FIELDS-1:0] keep);
      int tries;
      tries = 0;
      forever begin
        if (is_automatic(mode)) draw_auto_limits(next, keep);
        if (next.draw_mode_table(rng, MAX_LINKS, keep, mode)) break;
        tries++;
        if (tries == 100) $fatal(1, "no table for mode %0d fits %0d links", mode, MAX_LINKS);
      end
    endtask

    task draw_any_table(mt_tb_config next, int mode, bit [`MT_FIELDS-1:0] keep);
      if (is_encoder(mode)) next.draw_table(rng, MAX_LINKS, keep, mode);
      else draw_mode(next, mode, keep);
    endtask

    // Weights of the topology that a mode reads: B's, drawn from -8 to +7, in
    // modes 5 and 7, and A's in the others
    task draw_weights(mt_tb_config next, int mode);
      if (is_topology_b(mode)) next.draw_weights_b(rng);
      else draw_weights_a(next);
    endtask

    // Topology whose weights the walk wrote last; bring-up writes topology A's
    bit walk_topology_b = 1'b0;

    // A table for the next mode of a random walk. Entering a mode of the
    // other encoder topology writes that topology's weights for the same
    // commit half the time. The other half B reads A's codes as nibbles (or A
    // reads B's nibbles as codes), which the block must handle alike.
    task walk_table(mt_tb_config next, int mode, bit [`MT_FIELDS-1:0] keep);
      draw_any_table(next, mode, keep);
      if (!sends_latents(mode) || is_topology_b(mode) == walk_topology_b || rng.chance(50)) return;
      draw_weights(next, mode);
      write_weights(next);
      walk_topology_b = is_topology_b(mode);
      $display("walk: weights of mode %0d written for the commit", mode);
    endtask

    // Start of a test in one selection mode. For best-choice the table is
    // sized for N = 16, so that later commits change N alone. A test that
    // commits the encoder later keeps encoder set.
    task bring_up_mode(int mode, bit [`MT_FIELDS-1:0] keep, bit encoder = 1'b1);
      mt_tb_config next;
      int          count;
      power_up();
      read_regs(`MT_REG_ID, 5);
      next = new();
      next.draw_datapath(rng);
      next.draw_link_settings(rng);
      next.draw_frame_words(rng);
      count = fit_bc_n(next.bc_n);
      next.bc_n = fit_bc_n(`MT_BC_N_MAX);
      draw_mode(next, mode, keep);
      next.bc_n = count;
      next.tag_offset = u_source.fe_delay;
      write_config(next, encoder || !lean_bring_up);
      read_back(3);
      commit_and_wait();
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    task mixed_cells(int periods);
      cell_kind_e kinds [6] = '{CELLS_SHOWER, CELLS_RANDOM, CELLS_SHOWER, CELLS_PEDESTAL, CELLS_MAX, CELLS_ZERO};
      for (int done = 0; done < periods; done += 500) begin
        u_source.cells.kind = kinds[rng.range(0, 5)];
        wait_periods((periods - done < 500) ? periods - done : 500);
      end
    endtask

    // 20,000 crossings or more in one mode, in four parts. Each later part
    // commits new settings in the same mode: N of 1 and 16 for best-choice,
    // equal gains (ties everywhere) in the third part, new gains in the last.
    task run_mode_long(int mode);
      mt_tb_config next;
      int          dead;
      int          modes [$];
      u_source.bc0_at_wrap = 1'b1;
      bring_up_mode(mode, FIELD_TAG | FIELD_MODE, 1'b0);
      start_mode_watch();
      latency_reset();
      latency_from = cycle;
      next = new();
      for (int part = 0; part < 4; part++) begin
        if (part > 0) begin
          next.copy_from(shadow);
          if (mode == `MT_MODE_BEST_CHOICE) next.bc_n = fit_bc_n((part == 1) ? 1 : (part == 2) ? 16 : rng.range(2, 15));
          if (part == 2) begin
            next.gain[0] = rng.range(700, 1400);
            foreach (next.gain[i]) next.gain[i] = next.gain[0];
          end
          if (part == 3) foreach (next.gain[i]) next.gain[i] = rng.range(0, 2047);
          if (part >= 2) write_block(next, `MT_REG_GAIN_BASE, `MT_REG_GAIN_BASE + 2 * `MT_CELLS - 1);
          commit_table(next);
        end
        if (part == 2) begin
          // a link lost and found again in the middle of the part
          dead = rng.range(0, `MT_IN_LINKS - 1);
          mixed_cells(1500);
          u_source.link_state[dead] = rng.chance(50) ? LINK_DEAD_ZERO : LINK_DEAD_RANDOM;
          mixed_cells(500);
          u_source.link_state[dead] = LINK_ALIVE;
          mixed_cells(3000);
        end else begin
          mixed_cells(5000);
        end
      end
      report_latency("over the whole run");
      if (WITH_DUT != 0 && latency_count < 20000)
        tb_log.error($sformatf("latency measured on %0d frames, fewer than 20000", latency_count));
      modes.push_back(mode);
      report_modes(modes);
      read_back(2);
    endtask

    // Tests

    task test_best_choice_long();
      run_mode_long(`MT_MODE_BEST_CHOICE);
    endtask

    task test_stc_long();
      run_mode_long(`MT_MODE_STC);
    endtask

    task test_repeater_long();
      if (MAX_LINKS < REPEATER_MIN_LINKS) $fatal(1, "repeater_long needs MAX_LINKS %0d or more", REPEATER_MIN_LINKS);
      run_mode_long(`MT_MODE_REPEATER);
    endtask

    // The repeater where the build has room for it, and its rejection where not
    task test_repeater();
      mt_tb_config next;
      mt_tb_config good;
      int          modes [$];
      bring_up(FIELD_MODE);
      start_mode_watch();
      wait_periods(20);
      next = new();
      next.copy_from(shadow);
      if (MAX_LINKS >= REPEATER_MIN_LINKS) begin
        draw_mode(next, `MT_MODE_REPEATER, FIELD_MODE);
        commit_table(next);
        mixed_cells(800);
        u_source.link_state[rng.range(0, `MT_IN_LINKS - 1)] = LINK_DEAD_ZERO;
        mixed_cells(200);
        modes.push_back(`MT_MODE_REPEATER);
      end else begin
        if (next.draw_mode_table(rng, MAX_LINKS, FIELD_MODE, `MT_MODE_REPEATER))
          $fatal(1, "a repeater table fits %0d links", MAX_LINKS);
        good = new();
        good.copy_from(shadow);
        next.copy_from(good);

        // the mode alone breaks the payload rule, the capacity then breaks the links
        write_reg(`MT_REG_MODE, 8'(`MT_MODE_REPEATER));
        read_regs(`MT_REG_CHECK_STATUS, 1);
        next.mode = `MT_MODE_REPEATER;
        next.payload_cap = `MT_RAW_PAYLOAD_W;
        write_block(next, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
        read_regs(`MT_REG_CHECK_STATUS, 1);
        shadow.copy_from(next);
        commit_and_wait(1'b0);
        read_regs(`MT_REG_COMMIT_STATUS, 1);

        // every link enabled is still too few, and more is out of range
        write_reg(`MT_REG_OUT_LINKS, 8'(MAX_LINKS));
        read_regs(`MT_REG_CHECK_STATUS, 1);
        write_reg(`MT_REG_OUT_LINKS, 8'(REPEATER_MIN_LINKS));
        read_regs(`MT_REG_CHECK_STATUS, 1);

        // back to the encoder table
        write_reg(`MT_REG_OUT_LINKS, 8'(good.out_links));
        write_block(good, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
        write_reg(`MT_REG_MODE, 8'(good.mode));
        shadow.copy_from(good);
        read_regs(`MT_REG_CHECK_STATUS, 1);
        wait_periods(100);
      end
      modes.push_back(`MT_MODE_ENCODER);
      report_modes(modes);
    endtask

    // Commits from mode to mode under traffic, each mode twice in a random
    // order, and a new table in the same mode now and then
    task test_mode_changes();
      mt_tb_config next;
      int          modes [$];
      int          order [$];
      int          current;
      usable_modes(modes, FIELD_MODE);
      bring_up(FIELD_MODE);
      start_mode_watch();
      current = `MT_MODE_ENCODER;
      repeat (2) foreach (modes[i]) order.insert(rng.range(0, order.size()), modes[i]);
      next = new();
      foreach (order[i]) begin
        next.copy_from(shadow);
        if (order[i] == current && !rng.chance(50)) continue;
        next.bc_n = fit_bc_n(rng.range(1, 16));
        walk_table(next, order[i], FIELD_MODE);
        commit_table(next, rng.range(300, 500));
        current = order[i];
        mixed_cells(rng.range(20, 300));
      end
      report_modes(modes);
    endtask

    // All 48 cells at the maximum code in every mode the build can carry
    task test_max_code_modes();
      mt_tb_config next;
      int          modes [$];
      longint      sum;
      usable_modes(modes, FIELD_MODE);
      bring_up(FIELD_SUM | FIELD_MODE);
      start_mode_watch();
      sum = 0;
      for (int i = 0; i < `MT_CELLS; i++) if (active.link_enable[i/4]) sum += 240 * active.gain[i];
      sum_code_expected = sum_code(sum);
      u_source.cells.kind = CELLS_MAX;
      sum_from  = cycle + 3 * SLOT + L;
      sum_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(50);
      next = new();
      foreach (modes[i]) begin
        if (modes[i] == `MT_MODE_ENCODER) continue;
        next.copy_from(shadow);
        next.bc_n = fit_bc_n(rng.chance(50) ? `MT_BC_N_MAX : rng.range(1, 15));
        walk_table(next, modes[i], FIELD_MODE);
        commit_table(next);
        wait_periods(60);
      end
      sum_until = cycle + L;
      if (WITH_DUT != 0 && sum_frames == 0) tb_log.error("max_code_modes: no frame with the module sum field checked");
      report_modes(modes);
    endtask

    task test_params();
      bring_up();
      read_back(2);
      u_source.cells.kind = CELLS_RANDOM;
      wait_periods(700);
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(700);
    endtask

    task test_encoder_long();
      cell_kind_e kinds [4] = '{CELLS_SHOWER, CELLS_RANDOM, CELLS_SHOWER, CELLS_PEDESTAL};
      u_source.bc0_at_wrap = 1'b1;
      bring_up(FIELD_TAG);
      latency_reset();
      latency_from = cycle;
      repeat (40) begin
        u_source.cells.kind = kinds[rng.range(0, 3)];
        wait_periods(500);
      end
      report_latency("over 20000 crossings");
      read_back(2);
    endtask

    task test_max_code();
      longint sum;
      bring_up(FIELD_SUM);
      sum = 0;
      for (int i = 0; i < `MT_CELLS; i++) if (active.link_enable[i/4]) sum += 240 * active.gain[i];
      sum_code_expected = sum_code(sum);
      u_source.cells.kind = CELLS_MAX;
      sum_from  = cycle + 3 * SLOT + L;
      sum_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(300);
      sum_until = cycle + L;
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(40);
      if (WITH_DUT != 0 && sum_frames == 0) tb_log.error("max_code: no frame with the module sum field checked");
    endtask

    task test_zero_sum();
      bring_up(FIELD_SUM | FIELD_FLAGS);
      u_source.cells.kind = CELLS_ZERO;
      zero_from  = cycle + 3 * SLOT + L;
      zero_until = 64'h7FFF_FFFF_FFFF;
      wait_periods(300);
      zero_until = cycle + L;
      u_source.cells.kind = CELLS_PEDESTAL;
      wait_periods(100);
      if (WITH_DUT != 0 && zero_frames == 0) tb_log.error("zero_sum: no all-zero frame checked");
    endtask

    task test_link_loss();
      int links [$];
      for (int j = 0; j < `MT_IN_LINKS; j++) links.insert(rng.range(0, links.size()), j);
      bring_up();
      wait_periods(60);

      // Lock flags are read only while no link can change its lock, since a
      // link fed random words may lock and lose it in any crossing.
      u_source.link_state[links[0]] = LINK_DEAD_ZERO;
      wait_periods(30);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      u_source.slip[links[2]] = (u_source.slip[links[2]] + rng.range(1, 31)) % 32;
      wait_periods(40);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      u_source.link_state[links[1]] = LINK_DEAD_RANDOM;
      wait_periods(100);
      u_source.link_state[links[0]] = LINK_ALIVE;
      u_source.link_state[links[1]] = LINK_ALIVE;
      wait_periods(40);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
    endtask

    task test_crossing_reset_off_wrap();
      mt_tb_config next;
      int          target;
      longint      reset_period;
      u_source.bc0_at_wrap = 1'b1;
      bring_up();
      wait_periods(30);
      u_source.fcmd_plan[u_source.period_next()+2] = `MT_FCMD_CROSSING_RESET;
      wait_periods(50);
      u_source.fcmd_plan[u_source.period_next()+2+rng.range(0, 20)] = `MT_FCMD_CROSSING_RESET;
      wait_periods(50);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);

      // a crossing reset that jumps over an armed target delays the commit
      next = new();
      next.copy_from(shadow);
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      target = (u_source.crossing_next() + 400) % CROSSINGS;
      arm(target);
      reset_period = u_source.period_next() + 20;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_CROSSING_RESET;
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_cycle(u_source.phase0_of(reset_period + target) + L + SLOT);
      activate(u_source.phase0_of(reset_period + target) + L, shadow);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);
    endtask

    task test_commit_live();
      mt_tb_config next;
      bring_up();
      wait_periods(20);
      next = new();
      next.copy_from(shadow);
      next.draw_datapath(rng);
      write_datapath(next);
      shadow.copy_from(next);
      commit_and_wait();
      wait_periods(100);

      next.draw_table(rng, MAX_LINKS, '0);
      next.draw_link_settings(rng);
      next.draw_frame_words(rng);
      write_settings(next);
      shadow.copy_from(next);
      commit_and_wait();
      read_back(2);
      wait_periods(100);
    endtask

    task test_bad_table();
      mt_tb_config good;
      mt_tb_config bad;
      int          kinds [$];
      int          a;
      int          b;
      bring_up();
      good = new();
      good.copy_from(shadow);
      bad = new();

      // two fields overlap
      bad.copy_from(good);
      for (int k = 0; k < `MT_FIELDS; k++) if (bad.field_enable[k]) kinds.insert(rng.range(0, kinds.size()), k);
      a = kinds[0];
      b = kinds[1];
      bad.field_start[a] = bad.field_start[b] + rng.range(0, bad.field_width(b) - 1);
      write_block(bad, `MT_REG_FIELD_BASE, `MT_REG_CRC_FIELD + 1);
      shadow.copy_from(bad);
      read_regs(`MT_REG_CHECK_STATUS, 1);
      commit_and_wait(1'b0);

      // a field past the enabled links
      bad.copy_from(good);
      bad.field_start[`MT_FIELD_PAYLOAD] = 32 * bad.out_links - bad.payload_cap + rng.range(1, 8);
      write_block(bad, `MT_REG_FIELD_BASE, `MT_REG_CRC_FIELD + 1);
      read_regs(`MT_REG_CHECK_STATUS, 1);

      // payload rule: capacity below the latents, then payload disabled
      bad.copy_from(good);
      bad.field_start[`MT_FIELD_PAYLOAD] = good.field_start[`MT_FIELD_PAYLOAD];
      bad.payload_cap = `MT_LATENTS * bad.latent_width - rng.range(1, 8);
      write_block(bad, `MT_REG_FIELD_BASE, `MT_REG_CRC_FIELD + 1);
      read_regs(`MT_REG_CHECK_STATUS, 1);
      bad.copy_from(good);
      bad.field_enable[`MT_FIELD_PAYLOAD] = 1'b0;
      write_block(bad, `MT_REG_FIELD_BASE, `MT_REG_CRC_FIELD + 1);
      read_regs(`MT_REG_CHECK_STATUS, 1);
      write_block(good, `MT_REG_FIELD_BASE, `MT_REG_CRC_FIELD + 1);

      // settings out of range, one at a time
      write_reg(`MT_REG_LATENT_WIDTH, rng.chance(50) ? 8'd2 : 8'(rng.range(10, 15)));
      read_regs(`MT_REG_CHECK_STATUS, 1);
      write_reg(`MT_REG_LATENT_WIDTH, 8'(good.latent_width));
      write_reg(`MT_REG_BC_N, rng.chance(50) ? 8'd0 : 8'(rng.range(17, 31)));
      read_regs(`MT_REG_CHECK_STATUS, 1);
      write_reg(`MT_REG_BC_N, 8'(good.bc_n));
      write_reg(`MT_REG_OUT_LINKS, rng.chance(50) ? 8'd0 : 8'(rng.range(MAX_LINKS + 1, 15)));
      read_regs(`MT_REG_CHECK_STATUS, 1);
      write_reg(`MT_REG_OUT_LINKS, 8'(good.out_links));
      write_reg(`MT_REG_LOCK_N, 8'd0);
      read_regs(`MT_REG_CHECK_STATUS, 1);
      write_reg(`MT_REG_LOCK_N, 8'(good.lock_n));
      write_reg(`MT_REG_LOSS_N, 8'(rng.range(0, 1)));
      read_regs(`MT_REG_CHECK_STATUS, 1);
      bad.copy_from(good);
      bad.loss_n = 1;
      shadow.copy_from(bad);
      write_reg(`MT_REG_LOSS_N, 8'd1);
      commit_and_wait(1'b0);
      write_reg(`MT_REG_LOSS_N, 8'(good.loss_n));

      // every mode code is provided, so an automatic mode with a limit above 48 cells
      bad.copy_from(good);
      bad.mode = rng.chance(50) ? `MT_MODE_AUTO : `MT_MODE_AUTO_B;
      bad.auto_max_cells = rng.range(`MT_CELLS + 1, (1 << `MT_AUTO_MAX_W) - 1);
      write_reg(`MT_REG_AUTO_MAX_CELLS, 8'(bad.auto_max_cells));
      write_reg(`MT_REG_MODE, 8'(bad.mode));
      read_regs(`MT_REG_CHECK_STATUS, 1);
      shadow.copy_from(bad);
      commit_and_wait(1'b0);
      write_reg(`MT_REG_MODE, 8'(`MT_MODE_ENCODER));
      write_reg(`MT_REG_AUTO_MAX_CELLS, 8'(good.auto_max_cells));

      // valid again
      good.header = rng.next();
      write_reg(`MT_REG_HEADER, good.header);
      shadow.copy_from(good);
      read_regs(`MT_REG_CHECK_STATUS, 1);
      commit_and_wait();
    endtask

    task test_target_3564();
      mt_tb_config next;
      bring_up();
      arm(3564);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      arm(rng.range(3565, 4095));
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      next = new();
      next.copy_from(shadow);
      next.header = rng.next();
      write_reg(`MT_REG_HEADER, next.header);
      shadow.copy_from(next);
      commit_and_wait();
    endtask

    task test_cancel();
      mt_tb_config next;
      longint      first_period;
      longint      second_period;
      next = new();
      bring_up();
      next.copy_from(shadow);
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);

      // cancel of an armed commit
      commit(900, first_period);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      write_reg(`MT_REG_COMMIT_CTRL, 8'h01 << `MT_COMMIT_CANCEL);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_cycle(u_source.phase0_of(first_period) + L + SLOT);
      read_regs(`MT_REG_COMMIT_STATUS, 1);

      // a second arm replaces the target without cancelling
      commit(700, first_period);
      commit(900, second_period);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_cycle(u_source.phase0_of(first_period) + L + SLOT);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_cycle(u_source.phase0_of(second_period) + L + SLOT);
      activate(u_source.phase0_of(second_period) + L, shadow);
      read_regs(`MT_REG_COMMIT_STATUS, 1);

      // arm and cancel together act as a cancel, and a cancel of nothing does nothing
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      commit(700, first_period);
      write_reg(`MT_REG_COMMIT_CTRL, (8'h01 << `MT_COMMIT_ARM) | (8'h01 << `MT_COMMIT_CANCEL));
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      write_reg(`MT_REG_COMMIT_CTRL, 8'h01 << `MT_COMMIT_CANCEL);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_cycle(u_source.phase0_of(first_period) + L + SLOT);
    endtask

    task test_write_in_window();
      mt_tb_config next;
      longint      target_period;
      longint      window;
      longint      taken;
      next = new();
      bring_up();

      // a shadow write presented inside the window is not part of the commit
      next.copy_from(shadow);
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      commit(500, target_period);
      window = u_source.phase0_of(target_period);
      next.header = rng.next();
      write_reg(`MT_REG_HEADER, next.header, window + rng.range(8, 45) - 6);
      wait_cycle(window + L + SLOT);
      activate(window + L, shadow);
      shadow.copy_from(next);
      read_regs(`MT_REG_HEADER, 1);
      read_regs(`MT_REG_COMMIT_STATUS, 1);

      // the status read inside a window shows it open
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      commit(500, target_period);
      window = u_source.phase0_of(target_period);
      taken = window + rng.range(26, 48);
      read_regs(`MT_REG_COMMIT_STATUS, 1, taken - 6 - u_i2c.read_ack_delay());
      if (u_i2c.read_cycle + 6 != taken) $fatal(1, "status read taken in cycle %0d, not %0d", u_i2c.read_cycle + 6, taken);
      wait_cycle(window + L + SLOT);
      activate(window + L, shadow);

      // a cancel written inside the window waits for its end and finds nothing armed
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      commit(500, target_period);
      window = u_source.phase0_of(target_period);
      write_reg(`MT_REG_COMMIT_CTRL, 8'h01 << `MT_COMMIT_CANCEL, window + rng.range(8, 45) - 6);
      wait_cycle(window + L + SLOT);
      activate(window + L, shadow);
      read_regs(`MT_REG_COMMIT_STATUS, 1);
      wait_periods(40);
    endtask

    task test_strobe_missing();
      longint first;
      bring_up();
      wait_periods(20);
      first = u_source.period_next() + 3;
      u_source.slot_plan[first] = SLOT_MISSING;
      for (int i = 0; i < 2; i++) u_source.slot_plan[first+20+i] = SLOT_MISSING;
      for (int i = 0; i < 3; i++) u_source.slot_plan[first+40+i] = SLOT_MISSING;
      for (int i = 0; i < 5; i++) u_source.slot_plan[first+60+i] = SLOT_MISSING;
      for (int i = 0; i < 10; i++) u_source.slot_plan[first+90+2*i] = SLOT_MISSING;
      wait_periods(140);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      read_regs(`MT_REG_TIME_STATUS, 1);
      wait_periods(60);
    endtask

    task test_strobe_off_phase();
      longint first;
      int     phase;
      bring_up();
      wait_periods(20);
      first = u_source.period_next() + 3;
      u_source.slot_plan[first] = SLOT_OFF_PHASE;
      u_source.extra_phase_plan[first] = rng.range(1, 12);
      phase = rng.range(1, 12);
      for (int i = 0; i < 3; i++) begin
        u_source.slot_plan[first+20+i] = SLOT_OFF_PHASE;
        u_source.extra_phase_plan[first+20+i] = phase;
      end
      for (int i = 0; i < 6; i++) begin
        u_source.slot_plan[first+40+i] = SLOT_OFF_PHASE;
        u_source.extra_phase_plan[first+40+i] = (i % 2 == 0) ? 3 : 10;
      end
      wait_periods(80);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      read_regs(`MT_REG_TIME_STATUS, 1);
      wait_periods(60);
    endtask

    task test_strobe_doubled();
      longint first;
      int     phase;
      bring_up();
      wait_periods(20);
      first = u_source.period_next() + 3;
      phase = rng.range(1, 12);
      for (int i = 0; i < 30; i++) begin
        u_source.slot_plan[first+i] = SLOT_DOUBLED;
        u_source.extra_phase_plan[first+i] = phase;
      end
      for (int i = 40; i < 60; i++) begin
        u_source.slot_plan[first+i] = SLOT_DOUBLED;
        u_source.extra_phase_plan[first+i] = rng.range(1, 12);
      end
      wait_periods(80);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      read_regs(`MT_REG_TIME_STATUS, 1);
      wait_periods(60);
    endtask

    task test_relock();
      int late;
      int early;
      bring_up(FIELD_TAG);
      latency_reset();
      latency_from = cycle;
      wait_periods(60);
      report_latency("before the relocks");

      // the strobe comes late by q (1 to 6), then early: q of 7 to 12 after that
      late = rng.range(1, 6);
      u_source.shift_plan[u_source.period_next()+2] = late;
      wait_periods(40);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      latency_reset();
      wait_periods(60);
      report_latency($sformatf("after a relock %0d cycles late", late));
      early = rng.range(1, 6);
      u_source.shift_plan[u_source.period_next()+2] = late - early;
      wait_periods(40);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 2);
      latency_reset();
      wait_periods(60);
      report_latency($sformatf("after a relock %0d cycles early", early));
      read_regs(`MT_REG_TIME_STATUS, 1);
    endtask

    task test_out_link_reset();
      mt_tb_config next;
      longint      target_period;
      longint      at;
      bring_up();
      wait_periods(10);
      u_source.fcmd_plan[u_source.period_next()+2] = `MT_FCMD_OUT_LINK_RESET;
      wait_periods(20);
      at = u_source.period_next() + 2;
      u_source.fcmd_plan[at] = `MT_FCMD_OUT_LINK_RESET;
      u_source.fcmd_plan[at+rng.range(1, shadow.train_count)] = `MT_FCMD_OUT_LINK_RESET;
      wait_periods(30);

      // a commit of new training settings with an output link reset on its crossing
      next = new();
      next.copy_from(shadow);
      next.train_word = rng.next();
      next.train_count = rng.range(2, 12);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      write_block(next, `MT_REG_TRAIN_WORD, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      commit(400, target_period);
      u_source.fcmd_plan[target_period] = `MT_FCMD_OUT_LINK_RESET;
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      wait_periods(20);

      // no training frames with TRAIN_COUNT 0
      next.train_count = 0;
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      shadow.copy_from(next);
      commit_and_wait();
      u_source.fcmd_plan[u_source.period_next()+2] = `MT_FCMD_OUT_LINK_RESET;
      wait_periods(20);
      read_regs(`MT_REG_TRAIN_COUNT, 1);
    endtask

    task test_fcmd_invalid();
      bit [7:0] codes [5] = '{`MT_FCMD_IDLE, `MT_FCMD_CROSSING_RESET, `MT_FCMD_ORBIT_RESET, `MT_FCMD_IN_LINK_RESET,
                              `MT_FCMD_OUT_LINK_RESET};
      bit [7:0] word;
      bit       valid;
      bring_up();
      wait_periods(10);
      repeat (40) begin
        if (rng.chance(50)) begin
          word = codes[rng.range(0, 4)] ^ (8'h01 << rng.range(0, 7));
        end else begin
          do begin
            word = 8'(rng.next());
            valid = 1'b0;
            foreach (codes[i]) if (word == codes[i]) valid = 1'b1;
          end while (valid);
        end
        u_source.fcmd_queue.push_back(word);
        repeat (rng.range(0, 3)) u_source.fcmd_queue.push_back(`MT_FCMD_IDLE);
      end
      u_source.fcmd_queue.push_back(`MT_FCMD_ORBIT_RESET);
      repeat (20) u_source.fcmd_queue.push_back(`MT_FCMD_IDLE);
      u_source.fcmd_queue.push_back(`MT_FCMD_IN_LINK_RESET);
      wait_periods(160);
      read_regs(`MT_REG_FCMD_INVALID_COUNT, 1);
      read_regs(`MT_REG_ORBIT_COUNT, 1);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h01 << `MT_CLEAR_FCMD_INVALID);
      read_regs(`MT_REG_FCMD_INVALID_COUNT, 1);
    endtask

    task test_reset_mid_traffic();
      mt_tb_config next;
      longint      target_period;
      longint      strobe;
      longint      release_at;
      bring_up();
      wait_periods(30);

      // an armed commit is dropped by the reset
      commit(1500, target_period);
      strobe = u_source.phase0_of(u_source.period_next() + 30);
      release_at = strobe - 2;
      reset_block(release_at - rng.range(3, 40), release_at);

      // a strobe and a START in the first cycle after reset
      u_source.fcmd_plan[u_source.period_next()+4] = `MT_FCMD_CROSSING_RESET;
      read_regs(`MT_REG_ID, 5, release_at + 2);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      read_regs(`MT_REG_HEADER, 1);
      read_back(2);
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      read_counters();

      // the block works again after a new configuration
      shadow.set_reset();
      active.set_reset();
      next = new();
      next.draw(rng, MAX_LINKS, '0);
      write_settings(next);
      write_block(next, `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1);
      write_block(next, `MT_REG_DENSE_WEIGHT_BASE, `MT_REG_DENSE_SHIFT_BASE + `MT_LATENTS - 1);
      next.gain = shadow.gain;
      next.threshold = shadow.threshold;
      shadow.copy_from(next);
      commit_and_wait();
      wait_periods(100);
    endtask

    task test_counters();
      longint        first;
      mt_i2c_request request;
      bring_up();
      wait_periods(10);

      // one or more events for every counter
      first = u_source.period_next() + 3;
      u_source.slot_plan[first] = SLOT_MISSING;
      u_source.slot_plan[first+5] = SLOT_OFF_PHASE;
      u_source.extra_phase_plan[first+5] = rng.range(1, 12);
      u_source.fcmd_plan[first+10] = 8'h5A;
      u_source.fcmd_plan[first+11] = 8'h0E;
      u_source.fcmd_plan[first+15] = `MT_FCMD_CROSSING_RESET;
      wait_periods(30);
      u_source.fe_delay = 2;
      u_source.fcmd_plan[u_source.period_next()+2] = `MT_FCMD_CROSSING_RESET;
      wait_periods(40);
      u_source.fe_delay = 0;
      u_source.fcmd_plan[u_source.period_next()+2] = `MT_FCMD_CROSSING_RESET;
      wait_periods(10);
      read_counters();
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      request = new(I2C_READ_CURRENT, 0, 3);
      i2c(request);

      // clear some counters
      write_reg(`MT_REG_COUNTER_CLEAR, 8'(rng.range(1, 63)) | (rng.chance(50) ? 8'hC0 : 8'h00));
      read_counters();

      // address wrap, unmapped addresses, read-only registers and another device
      read_regs(16'hFFFF, 3);
      write_reg(`MT_REG_ID, 8'(rng.next()));
      write_reg(`MT_REG_STROBE_ERR_COUNT, 8'(rng.next()));
      write_reg(16'h0005, 8'(rng.next()));
      write_reg(16'h7000, 8'(rng.next()));
      read_regs(`MT_REG_ID, 6);
      read_regs(16'h7000, 1);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      request = new(I2C_PROBE, 0);
      i2c(request);
      read_regs(`MT_REG_MAX_LINKS, 3);
    endtask

    task test_tag_offset();
      mt_tb_config next;
      u_source.fe_delay = rng.range(1, 7);
      bring_up();
      read_regs(`MT_REG_TAG_MISMATCH_COUNT, 1);
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h01 << `MT_CLEAR_TAG_MISMATCH);
      wait_periods(50);
      read_regs(`MT_REG_TAG_MISMATCH_COUNT, 1);

      // a wrong offset
      next = new();
      next.copy_from(shadow);
      next.tag_offset = (u_source.fe_delay + rng.range(1, 8)) % 16;
      write_reg(`MT_REG_TAG_OFFSET, 8'(next.tag_offset));
      shadow.copy_from(next);
      commit_and_wait();
      wait_periods(50);
      read_regs(`MT_REG_TAG_MISMATCH_COUNT, 1);
    endtask

    // Threshold-sum mode
    mt_threshold_watch watch;
    longint            switch_at;

    task start_threshold_watch();
      watch = new(BUF_DEPTH);
      if (WITH_DUT != 0) tb_log.threshold_watch = watch;
    endtask

    // A threshold-sum table that fits the build, P at least min_cap
    task draw_threshold_table(mt_tb_config next, bit [`MT_FIELDS-1:0] keep, int min_cap = `MT_REC_EMPTY_W);
      int tries;
      tries = 0;
      while (!next.draw_mode_table(rng, MAX_LINKS, keep | FIELD_FLAGS, `MT_MODE_THRESHOLD) ||
             next.payload_cap < min_cap) begin
        tries++;
        if (tries == 200) $fatal(1, "no threshold-sum table with P of %0d or more fits %0d links", min_cap, MAX_LINKS);
      end
    endtask

    // Gains and thresholds that let the cell source choose the cells above threshold
    task write_thresholds(mt_tb_config next);
      mt_cell_source::draw_thresholds(rng, next);
      write_block(next, `MT_REG_GAIN_BASE, `MT_REG_GAIN_BASE + 2 * `MT_CELLS - 1);
      write_block(next, `MT_REG_THRESH_BASE, `MT_REG_THRESH_BASE + 2 * `MT_CELLS - 1);
    endtask

    // Commit the shadow, already written as next, and plan what the target
    // frame must show: its truncation flag, and whether it takes no payload.
    // A commit that discards the queue also restarts the stream readers.
    // A load of zero or more is started with the target crossing.
    task commit_planned(mt_tb_config next, bit flag, bit empty, bit discard, int ahead = 400, bit clear_after = 1'b0,
                        real load = -1.0);
      longint target_period;
      shadow.copy_from(next);
      commit(ahead, target_period);
      if (load >= 0.0) u_source.cells.plan_load(target_period, next, load * next.payload_cap);
      switch_at = u_source.phase0_of(target_period) + L;
      watch.plan_table(switch_at, next);
      watch.plan_check(switch_at, flag, empty);
      if (clear_after) watch.plan_check(switch_at + SLOT, 1'b0, 1'b0);
      if (discard) watch.plan_resync(switch_at);
      if (mode_watched) plan_mode(switch_at, next);
      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // Records averaging load x P bits under a table
    function void set_load_for(mt_tb_config layout, real load);
      u_source.cells.set_boundaries(layout);
      u_source.cells.set_record_bits(load * layout.payload_cap);
      u_source.cells.kind = CELLS_OCCUPANCY;
    endfunction

    function void set_load(real load);
      set_load_for(active, load);
    endfunction

    // A test that commits the encoder later sets encoder, which keeps the
    // convolution weights of the short bring-up.
    task bring_up_threshold(bit [`MT_FIELDS-1:0] keep, int min_cap = `MT_REC_EMPTY_W, bit encoder = 1'b0);
      mt_tb_config next;
      start_threshold_watch();
      power_up();
      read_regs(`MT_REG_ID, 5);
      next = new();
      next.draw_datapath(rng);
      next.draw_link_settings(rng);
      next.draw_frame_words(rng);
      draw_threshold_table(next, keep, min_cap);
      next.tag_offset = u_source.fe_delay;
      write_settings(next);
      write_block(next, `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1, encoder || !lean_bring_up);
      if (!encoder && lean_bring_up) next.clear_encoder();
      write_thresholds(next);
      read_back(3);
      commit_planned(next, 1'b0, 1'b1, 1'b1, 400, 1'b0, 0.9);
    endtask

    function void report_stream(string what);
      if (WITH_DUT == 0) return;
      $display("%s: %s", what, watch.expected_meter.summary());
      $display("%s: %s", what, watch.block_meter.summary());
      $display("%s: %0d frames checked against the discard rules, %0d expected frames differ from them", what,
               watch.direct_checks, watch.expected_misses);
    endfunction

    function void check_planned();
      if (WITH_DUT != 0 && watch.pending_checks() != 0)
        tb_log.error($sformatf("%0d planned frame checks never met their frame", watch.pending_checks()));
    endfunction

    // 20,000 crossings in one table, with loads from half to more than P
    task test_threshold_long();
      real        loads [5] = '{0.5, 0.9, 0.9, 1.0, 1.2};
      cell_kind_e kinds [5] = '{CELLS_SHOWER, CELLS_RANDOM, CELLS_PEDESTAL, CELLS_ZERO, CELLS_MAX};
      u_source.bc0_at_wrap = 1'b1;
      bring_up_threshold(FIELD_TAG);
      latency_reset();
      latency_from = cycle;
      watch.expected_meter.clear();
      watch.block_meter.clear();
      repeat (40) begin
        if (rng.chance(70)) set_load(loads[rng.range(0, 4)]);
        else u_source.cells.kind = kinds[rng.range(0, 4)];
        wait_periods(500);
      end
      wait_periods(10);
      report_latency("over 20000 crossings in threshold-sum mode");
      if (WITH_DUT != 0 && latency_count < 20000)
        tb_log.error($sformatf("latency measured on %0d frames, fewer than 20000", latency_count));
      report_stream("threshold_long");
      if (WITH_DUT != 0 && watch.expected_meter.records < 19900)
        tb_log.error($sformatf("only %0d records read from the expected frames", watch.expected_meter.records));
      check_planned();
      read_back(2);
    endtask

    // Poisson occupancy at 90% of P. The table keeps the tag, flags and record
    // pointer fields ahead of the payload and fills the enabled links with P.
    function void poisson_table(mt_tb_config next, int links);
      next.mode = `MT_MODE_THRESHOLD;
      next.out_links = links;
      for (int k = 0; k < `MT_FIELDS; k++) begin
        next.field_enable[k] = 1'b0;
        next.field_start[k] = rng.range(0, 511);
      end
      next.field_enable[`MT_FIELD_TAG] = 1'b1;
      next.field_start[`MT_FIELD_TAG] = 0;
      next.field_enable[`MT_FIELD_FLAGS] = 1'b1;
      next.field_start[`MT_FIELD_FLAGS] = `MT_CNUM_W;
      next.field_enable[`MT_FIELD_POINTER] = 1'b1;
      next.field_start[`MT_FIELD_POINTER] = `MT_CNUM_W + `MT_FLAGS_W;
      next.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      next.field_start[`MT_FIELD_PAYLOAD] = `MT_CNUM_W + `MT_FLAGS_W + `MT_POINTER_W;
      next.payload_cap = `MT_LINK_W * links - next.field_start[`MT_FIELD_PAYLOAD];
    endfunction

    function void report_share(int links);
      mt_stream_meter meters [2];
      real            target;
      if (WITH_DUT == 0) return;
      meters[0] = watch.expected_meter;
      meters[1] = watch.block_meter;
      target = 0.9 * active.payload_cap;
      foreach (meters[i]) begin
        $display("truncation share, OUT_LINKS %0d, P %0d, BUF_DEPTH %0d: %s", links, active.payload_cap, BUF_DEPTH,
                 meters[i].summary());
        if (meters[i].records < 4900)
          tb_log.error($sformatf("%s frames: %0d records at P %0d, too few to measure the share", meters[i].name,
                                 meters[i].records, active.payload_cap));
        else if (meters[i].truncated * 1000 >= meters[i].records)
          tb_log.error($sformatf("%s frames: %0d of %0d crossings truncated at P %0d, not fewer than 1 in 1000",
                                 meters[i].name, meters[i].truncated, meters[i].records, active.payload_cap));
      end
      // the load itself, read from the model's records
      if (meters[0].records > 0 &&
          (real'(meters[0].record_bits_total) / meters[0].records < 0.98 * target ||
           real'(meters[0].record_bits_total) / meters[0].records > 1.02 * target))
        tb_log.error($sformatf("mean record %0.1f bits at P %0d, the test draws for %0.1f",
                               real'(meters[0].record_bits_total) / meters[0].records, active.payload_cap, target));
    endfunction

    task test_threshold_poisson();
      mt_tb_config next;
      int          links [$];
      int          caps [$];
      int          counts [5] = '{3, 4, 7, 13, 14};
      u_source.bc0_at_wrap = 1'b1;
      bring_up_threshold(FIELD_TAG);

      // P fills the links, and must reach 69 / 0.9 bits for the load to be met
      foreach (counts[i]) begin
        if (counts[i] > MAX_LINKS || `MT_LINK_W * counts[i] - 25 < 77) continue;
        links.push_back(counts[i]);
        caps.push_back(`MT_LINK_W * counts[i] - 25);
      end
      while (links.size() > 3) begin
        void'(links.pop_front());
        void'(caps.pop_front());
      end
      if (links.size() == 1) begin
        links.push_front(links[0]);
        caps.push_front(80);
      end

      next = new();
      foreach (links[i]) begin
        next.copy_from(shadow);
        poisson_table(next, links[i]);
        next.payload_cap = caps[i];
        write_settings(next);
        if (i > 0) report_share(links[i-1]);
        commit_planned(next, 1'b1, 1'b1, 1'b1, 400, 1'b0, 0.9);
        watch.expected_meter.clear();
        watch.block_meter.clear();
        wait_periods(5000);
      end
      report_share(links[links.size()-1]);
      check_planned();
    endtask

    // Into the mode and out of it to each other mode, with records queued
    task test_threshold_mode_switch();
      mt_tb_config next;
      int          modes [$];
      start_threshold_watch();
      usable_modes(modes, FIELD_MODE | FIELD_FLAGS, `MT_MODE_THRESHOLD);
      bring_up(FIELD_MODE | FIELD_FLAGS);
      start_mode_watch();
      next = new();
      next.copy_from(shadow);
      write_thresholds(next);
      shadow.copy_from(next);
      foreach (modes[i]) begin
        // enter: the queue is empty, so the frame takes nothing and is not flagged
        next.copy_from(shadow);
        draw_threshold_table(next, FIELD_MODE);
        write_settings(next);
        commit_planned(next, 1'b0, 1'b1, 1'b1, rng.range(300, 500), 1'b0, 1.1);
        wait_periods(rng.range(60, 150));

        // leave with records queued: the first frame in the new mode is flagged
        next.copy_from(shadow);
        next.bc_n = fit_bc_n(rng.range(1, 16));
        walk_table(next, modes[i], FIELD_MODE | FIELD_FLAGS);
        write_settings(next);
        commit_planned(next, 1'b1, 1'b0, 1'b1, rng.range(300, 500), 1'b1);
        u_source.cells.kind = CELLS_SHOWER;
        wait_periods(rng.range(20, 60));
      end
      modes.push_back(`MT_MODE_THRESHOLD);
      report_modes(modes);
      report_stream("threshold_mode_switch");
      check_planned();
    endtask

    // Commits in the mode: P shrinks, the table is kept, a disabled field
    // moves, P grows again
    task test_threshold_shrink_p();
      mt_tb_config next;
      int          kinds [$];
      int          moved;
      int          first_cap;
      bring_up_threshold(FIELD_TAG, 100);
      first_cap = active.payload_cap;
      set_load(1.1);
      wait_periods(150);
      next = new();

      // P shrinks with the buffer full
      next.copy_from(shadow);
      next.payload_cap = rng.range(`MT_REC_EMPTY_W, next.payload_cap - 20);
      write_block(next, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
      commit_planned(next, 1'b1, 1'b1, 1'b1, 400, 1'b0, 1.1);
      wait_periods(150);

      // new thresholds alone keep the queue; a light load first, so that no record is cut
      set_load(0.3);
      wait_periods(60);
      next.copy_from(shadow);
      mt_cell_source::draw_thresholds(rng, next);
      write_block(next, `MT_REG_THRESH_BASE, `MT_REG_THRESH_BASE + 2 * `MT_CELLS - 1);
      commit_planned(next, 1'b0, 1'b0, 1'b0, 400, 1'b0, 0.3);
      wait_periods(40);

      // a field start changes, the capacity does not
      set_load(1.1);
      wait_periods(100);
      next.copy_from(shadow);
      for (int k = 0; k < `MT_FIELD_POINTER; k++) if (!next.field_enable[k]) kinds.push_back(k);
      if (kinds.size() > 0) begin
        moved = kinds[rng.range(0, kinds.size() - 1)];
        next.field_start[moved] = next.field_start[moved] ^ rng.range(1, 511);
      end else begin
        next.field_enable[`MT_FIELD_SUM] = 1'b0;
      end
      write_block(next, `MT_REG_FIELD_BASE, `MT_REG_PAYLOAD_CAP + 1);
      commit_planned(next, 1'b1, 1'b1, 1'b1);
      wait_periods(100);

      // P grows back to the first table's, which fits the same starts
      next.copy_from(shadow);
      next.payload_cap = first_cap;
      write_block(next, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
      commit_planned(next, 1'b1, 1'b1, 1'b1, 400, 1'b0, 0.9);
      wait_periods(100);
      report_stream("threshold_shrink_p");
      check_planned();
    endtask

    // Frames from the period on are training frames for train crossings
    function void plan_training(longint period, int train);
      longint first;
      first = u_source.phase0_of(period) + L;
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      if (train > 0) watch.plan_skip(first, first + SLOT * (train - 1));
      watch.plan_check(first + SLOT * train, 1'b1, 1'b1);
      watch.plan_resync(first + SLOT * train);
    endfunction

    task test_threshold_out_link_reset();
      mt_tb_config next;
      longint      period;
      int          again;
      bring_up_threshold(FIELD_TAG);
      set_load(1.05);
      wait_periods(120);

      // one reset with the buffer full
      plan_training(u_source.period_next() + 3, active.train_count);
      wait_periods(80);

      // a second reset during training restarts the count
      period = u_source.period_next() + 3;
      again = rng.range(1, active.train_count);
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      watch.plan_skip(u_source.phase0_of(period) + L, u_source.phase0_of(period + again) + L - SLOT);
      plan_training(period + again, active.train_count);
      wait_periods(80);

      // TRAIN_COUNT 0: the frame of the reset is the first data frame. The
      // commit changes no table, so the queue stays.
      set_load(0.3);
      wait_periods(60);
      next = new();
      next.copy_from(shadow);
      next.train_count = 0;
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      commit_planned(next, 1'b0, 1'b0, 1'b0);
      set_load(1.05);
      wait_periods(100);
      plan_training(u_source.period_next() + 3, 0);
      wait_periods(60);
      read_regs(`MT_REG_TRAIN_COUNT, 1);
      report_stream("threshold_out_link_reset");
      check_planned();
    endtask

    // Commit whose target lands offset crossings after an output link reset on
    // crossing R, so 0 is R itself and TRAIN_COUNT is the first data frame D.
    // The training frames are skipped, and D must take no payload and carry
    // the truncation flag when records were lost.
    task commit_with_training(mt_tb_config next, int offset, bit flag, real load);
      longint target_period;
      longint first;
      longint data_at;
      shadow.copy_from(next);
      commit(400, target_period);
      u_source.cells.plan_load(target_period, next, load * next.payload_cap);
      u_source.fcmd_plan[target_period - offset] = `MT_FCMD_OUT_LINK_RESET;
      first = u_source.phase0_of(target_period - offset) + L;
      data_at = first + SLOT * active.train_count;
      switch_at = u_source.phase0_of(target_period) + L;
      watch.plan_table(switch_at, next);
      if (active.train_count > 0) watch.plan_skip(first, data_at - SLOT);
      watch.plan_check(data_at, flag, 1'b1);
      watch.plan_check(data_at + SLOT, 1'b0, 1'b0);
      watch.plan_resync(data_at);
      wait_cycle(data_at + 2 * SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      wait_periods(rng.range(20, 40));
    endtask

    // Commits that enter, leave or change the threshold-sum mode on a training
    // frame, on R and on D, with records queued before R
    task test_threshold_train_commits();
      mt_tb_config next;
      int          train;
      int          offsets [3];
      bring_up_threshold(FIELD_MODE | FIELD_FLAGS, 100, 1'b1);
      set_load(0.5);
      wait_periods(40);

      // TRAIN_COUNT of 2 or more, so that a target can fall inside training
      next = new();
      next.copy_from(shadow);
      next.train_count = rng.range(2, 6);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      commit_planned(next, 1'b0, 1'b0, 1'b0, 400, 1'b0, 0.5);
      wait_periods(30);
      train = active.train_count;
      offsets = '{rng.range(1, train - 1), train, 0};

      // P changes: every queued record and every training record is lost
      foreach (offsets[i]) begin
        next.copy_from(shadow);
        next.payload_cap = next.payload_cap - rng.range(1, 8);
        write_block(next, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
        commit_with_training(next, offsets[i], 1'b1, 0.5);
      end

      // leave and enter again, a target on a training frame, on D and on R.
      // Entering on D finds nothing to lose, so D is not flagged.
      foreach (offsets[i]) begin
        next.copy_from(shadow);
        draw_mode(next, `MT_MODE_ENCODER, FIELD_MODE | FIELD_FLAGS);
        write_settings(next);
        commit_with_training(next, offsets[i], 1'b1, 0.5);

        next.copy_from(shadow);
        draw_threshold_table(next, FIELD_MODE | FIELD_FLAGS);
        write_settings(next);
        commit_with_training(next, offsets[i], (offsets[i] != train), 0.5);
      end

      // TRAIN_COUNT 0: R is D. Leaving on R flags it, entering on R loses nothing.
      next.copy_from(shadow);
      next.train_count = 0;
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      commit_planned(next, 1'b0, 1'b0, 1'b0, 400, 1'b0, 0.5);
      wait_periods(30);
      next.copy_from(shadow);
      draw_mode(next, `MT_MODE_ENCODER, FIELD_MODE | FIELD_FLAGS);
      write_settings(next);
      commit_with_training(next, 0, 1'b1, 0.5);
      next.copy_from(shadow);
      draw_threshold_table(next, FIELD_MODE | FIELD_FLAGS);
      write_settings(next);
      commit_with_training(next, 0, 1'b0, 0.5);
      report_stream("threshold_train_commits");
      check_planned();
    endtask

    // A link lost mid-run: the records of its crossings carry the link error
    // flag. Zero words never qualify, so every such record is flagged. Random
    // words can pass a header check now and then, so that part is only counted.
    function int flagged_records(mt_stream_meter meter, int first, int last, bit strict);
      int flagged;
      flagged = 0;
      for (int c = first; c != last; c = (c + 1) % CROSSINGS) begin
        if (meter.link_error_of.exists(c) && meter.link_error_of[c]) flagged++;
        else if (strict)
          tb_log.error($sformatf("%s stream: record of crossing %0d, a link lost, has no link error flag", meter.name,
                                 c));
      end
      return flagged;
    endfunction

    task test_threshold_link_loss();
      int             links [$];
      int             dead;
      int             crossings [5];
      int             flagged;
      mt_stream_meter meters [2];
      bring_up_threshold(FIELD_TAG);
      set_load(0.8);
      wait_periods(60);
      for (int j = 0; j < `MT_IN_LINKS; j++) if (active.link_enable[j]) links.push_back(j);
      dead = links[rng.range(0, links.size() - 1)];
      crossings[0] = u_source.crossing_next();
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(150);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      crossings[1] = u_source.crossing_next();
      u_source.link_state[dead] = LINK_ALIVE;
      wait_periods(100);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      crossings[2] = u_source.crossing_next();
      u_source.link_state[dead] = LINK_DEAD_RANDOM;
      wait_periods(100);
      crossings[3] = u_source.crossing_next();
      u_source.link_state[dead] = LINK_ALIVE;
      wait_periods(100);
      crossings[4] = u_source.crossing_next();
      meters[0] = watch.expected_meter;
      meters[1] = watch.block_meter;
      report_stream("threshold_link_loss");
      if (WITH_DUT != 0) begin
        foreach (meters[i]) begin
          flagged = flagged_records(meters[i], (crossings[0] + 2) % CROSSINGS, (crossings[1] + CROSSINGS - 1) % CROSSINGS,
                                    1'b1);
          $display("threshold_link_loss: %s stream: link %0d sends zero words from crossing %0d to %0d, %0d records flagged",
                   meters[i].name, dead, crossings[0], crossings[1], flagged);
          if (flagged_records(meters[i], (crossings[0] + CROSSINGS - 40) % CROSSINGS,
                              (crossings[0] + CROSSINGS - 1) % CROSSINGS, 1'b0) != 0)
            tb_log.error($sformatf("%s stream: records before the loss have the link error flag", meters[i].name));
          flagged = flagged_records(meters[i], crossings[2], crossings[3], 1'b0);
          $display("threshold_link_loss: %s stream: link %0d sends random words from crossing %0d to %0d, %0d records flagged",
                   meters[i].name, dead, crossings[2], crossings[3], flagged);
          if (flagged == 0)
            tb_log.error($sformatf("%s stream: no record flagged while the link sent random words", meters[i].name));
          if (flagged_records(meters[i], (crossings[4] + CROSSINGS - 30) % CROSSINGS, crossings[4], 1'b0) != 0)
            tb_log.error($sformatf("%s stream: records after the link came back have the link error flag",
                                   meters[i].name));
        end
      end
      check_planned();
    endtask

    // Cover-point tests: latent widths, link counts, field edges, I2C access,
    // fast commands, every input link and every event counter

    // A byte read in pass B, compared with a value the test knows as well as
    // with the model
    task read_expect(int address, bit [7:0] value, string what);
      mt_i2c_request request;
      request = new(I2C_READ, address, 1);
      i2c(request);
      if (WITH_DUT != 0 && request.data[0] !== value)
        tb_log.error($sformatf("%s: register %04h reads %02h, expected %02h", what, address, request.data[0], value));
    endtask

    // A rejected commit would miss the cover point, so the test asks for done
    // alone after each one.
    task expect_committed(string what);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, what);
    endtask

    // Enabled fields in a random order over exactly `links` links. The field
    // `first` starts at bit 0 and `last` ends on the last bit when given.
    // Returns 0 when they do not fit, or when the CRC field finds no half
    // word between first and last in this order.
    function bit spread_fields(mt_tb_config next, int links, int first = -1, int last = -1);
      int order [$];
      int total;
      next.out_links = links;
      total = 0;
      for (int k = 0; k < `MT_FIELDS; k++) begin
        if (!next.field_enable[k]) begin
          next.field_start[k] = rng.range(0, 511);
          continue;
        end
        total += next.field_width(k);
        if (k != first && k != last) order.insert(rng.range(0, order.size()), k);
      end
      if (total > 32 * links) return 1'b0;
      if (first >= 0) order.push_front(first);
      if (last >= 0) order.push_back(last);
      return next.lay_out(rng, order, links, 50, -1, first >= 0, last >= 0);
    endfunction

    // Showers, then random codes, so that every payload bit can toggle
    task live_cells(int periods);
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(periods / 2);
      u_source.cells.kind = CELLS_RANDOM;
      wait_periods(periods - periods / 2);
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    function int links_for(mt_tb_config next);
      int total;
      total = 0;
      for (int k = 0; k < `MT_FIELDS; k++) if (next.field_enable[k]) total += next.field_width(k);
      return (total + 31) / 32;
    endfunction

    // Encoder table at one latent width, always with the mode field. Other
    // fields outside keep are dropped until the table fits, and 0 is returned
    // when it cannot.
    function bit encoder_table(mt_tb_config next, int width, bit [`MT_FIELDS-1:0] keep);
      int links;
      next.mode = `MT_MODE_ENCODER;
      next.latent_width = width;
      keep[`MT_FIELD_MODE] = 1'b1;
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++) next.field_enable[k] = keep[k] || rng.chance(80);
      next.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      next.field_enable[`MT_FIELD_CRC] = keep[`MT_FIELD_CRC] || rng.chance(50);
      next.field_enable[`MT_FIELD_REPORT] = keep[`MT_FIELD_REPORT] || rng.chance(50);
      next.payload_cap = `MT_LATENTS * width + (rng.chance(50) ? 0 : rng.range(1, 24));
      if (links_for(next) > MAX_LINKS) next.payload_cap = `MT_LATENTS * width;
      for (int k = 0; k < `MT_FIELDS && links_for(next) > MAX_LINKS; k++)
        if (!keep[k] && k != `MT_FIELD_PAYLOAD) next.field_enable[k] = 1'b0;
      links = links_for(next);
      if (links > MAX_LINKS) return 1'b0;
      return spread_fields(next, rng.range(links, (links < MAX_LINKS) ? links + 1 : links));
    endfunction

    // Every latent width from 3 to 9 in a random order, each committed under
    // encoder traffic
    task test_latent_widths();
      mt_tb_config next;
      int          widths [$];
      int          done;
      u_source.bc0_at_wrap = 1'b1;
      bring_up(FIELD_TAG);
      for (int w = `MT_LW_MIN; w <= `MT_LW_MAX; w++) widths.insert(rng.range(0, widths.size()), w);
      next = new();
      done = 0;
      foreach (widths[i]) begin
        next.copy_from(shadow);
        if (!encoder_table(next, widths[i], FIELD_TAG)) begin
          $display("latent width %0d skipped: %0d links cannot carry it", widths[i], MAX_LINKS);
          continue;
        end
        commit_table(next, 250);
        expect_committed($sformatf("latent width %0d", widths[i]));
        live_cells(200);
        done++;
      end
      $display("latent_widths: %0d widths committed", done);
      if (MAX_LINKS >= 6 && done != `MT_LW_MAX - `MT_LW_MIN + 1)
        tb_log.error($sformatf("only %0d latent widths committed", done));
    endtask

    // Best-choice with N = 1 on a single link and N = 16 over every link, then
    // the encoder over every link
    task test_bc_n_out_links();
      mt_tb_config next;
      int          modes [$];
      bring_up_mode(`MT_MODE_BEST_CHOICE, FIELD_TAG | FIELD_MODE);
      start_mode_watch();
      wait_periods(20);
      next = new();

      // tag, mode, flags and one 13-bit pair fill the one link exactly
      next.copy_from(shadow);
      next.bc_n = 1;
      next.payload_cap = `MT_BC_PAIR_W;
      foreach (next.field_enable[k]) next.field_enable[k] = 1'b0;
      next.field_enable[`MT_FIELD_TAG] = 1'b1;
      next.field_enable[`MT_FIELD_MODE] = 1'b1;
      next.field_enable[`MT_FIELD_FLAGS] = 1'b1;
      next.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      if (!spread_fields(next, 1)) $fatal(1, "N = 1 does not fit one link");
      commit_table(next, 250);
      expect_committed("BC_N 1 on one link");
      live_cells(300);

      // N = 16, or the most the build carries, over MAX_LINKS links
      next.copy_from(shadow);
      next.bc_n = fit_bc_n(`MT_BC_N_MAX);
      foreach (next.field_enable[k]) next.field_enable[k] = 1'b1;
      next.field_enable[`MT_FIELD_POINTER] = rng.chance(50);
      next.payload_cap = `MT_BC_PAIR_W * next.bc_n;
      for (int k = 0; k < `MT_FIELDS && links_for(next) > MAX_LINKS; k++)
        if (k != `MT_FIELD_TAG && k != `MT_FIELD_MODE && k != `MT_FIELD_PAYLOAD) next.field_enable[k] = 1'b0;
      if (!spread_fields(next, MAX_LINKS)) $fatal(1, "N = %0d does not fit %0d links", next.bc_n, MAX_LINKS);
      commit_table(next, 250);
      expect_committed($sformatf("BC_N %0d on %0d links", next.bc_n, MAX_LINKS));
      live_cells(300);

      // N = 1 over every link
      next.copy_from(shadow);
      next.bc_n = 1;
      next.payload_cap = `MT_BC_PAIR_W + rng.range(0, 20);
      void'(spread_fields(next, MAX_LINKS));
      commit_table(next, 250);
      expect_committed($sformatf("BC_N 1 on %0d links", MAX_LINKS));
      live_cells(200);

      // the encoder over every link
      next.copy_from(shadow);
      if (!encoder_table(next, rng.range(`MT_LW_MIN, `MT_LW_MAX), FIELD_TAG | FIELD_MODE)) begin
        if (!encoder_table(next, `MT_LW_MIN, FIELD_TAG | FIELD_MODE)) $fatal(1, "no encoder table fits");
      end
      void'(spread_fields(next, MAX_LINKS));
      commit_table(next, 250);
      expect_committed($sformatf("encoder on %0d links", MAX_LINKS));
      live_cells(200);
      modes.push_back(`MT_MODE_BEST_CHOICE);
      modes.push_back(`MT_MODE_ENCODER);
      report_modes(modes);
    endtask

    // Every field kind enabled, each placed once at bit 0 and once ending on
    // the last bit of the last enabled link
    task test_field_edges();
      mt_tb_config next;
      int          kinds [$];
      int          links;
      int          width;
      bring_up(FIELD_TAG);
      for (int k = 0; k < `MT_FIELDS; k++) kinds.insert(rng.range(0, kinds.size()), k);
      next = new();
      foreach (kinds[i]) begin
        next.copy_from(shadow);
        next.mode = `MT_MODE_ENCODER;
        foreach (next.field_enable[k]) next.field_enable[k] = 1'b1;
        width = rng.range(`MT_LW_MIN, `MT_LW_MAX);
        do begin
          next.latent_width = width;
          next.payload_cap = `MT_LATENTS * width + (rng.chance(50) ? 0 : rng.range(1, 24));
          if (links_for(next) > MAX_LINKS) next.payload_cap = `MT_LATENTS * width;
          width--;
        end while (links_for(next) > MAX_LINKS && width >= `MT_LW_MIN);
        links = links_for(next);
        if (links > MAX_LINKS) $fatal(1, "every field does not fit %0d links", MAX_LINKS);
        links = rng.range(links, (links < MAX_LINKS) ? links + 1 : links);
        // The CRC field between the two pinned fields may find no half word in
        // one order of the others, so the order is drawn again, on one more
        // link when the build has it.
        for (int tries = 0; !spread_fields(next, links, kinds[i], kinds[(i+1)%kinds.size()]); tries++) begin
          if (tries == 40 && links < MAX_LINKS) links++;
          if (tries == 80) $fatal(1, "field table %0d does not fit %0d links", i, links);
        end
        $display("field table %0d: kind %0d at bit 0, kind %0d ends at bit %0d", i, kinds[i],
                 kinds[(i+1)%kinds.size()], 32 * links - 1);
        commit_table(next, 250);
        expect_committed($sformatf("field table %0d", i));
        live_cells(150);
      end
    endtask

    // Writes and reads of the register map, with refused and odd accesses
    task test_i2c_access();
      mt_tb_config   next;
      mt_i2c_request request;
      bit [7:0]      value;
      bit [7:0]      used;
      int            picked;
      bring_up();
      wait_periods(10);

      // a block written and read back
      next = new();
      next.copy_from(shadow);
      next.draw_frame_words(rng);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      read_regs(`MT_REG_TRAIN_COUNT, 11);
      read_expect(`MT_REG_HEADER, next.header, "header written");
      read_expect(`MT_REG_TRAIN_WORD + 3, next.train_word[31:24], "training word written");

      // one gain written byte by byte, with junk in its unused bits
      picked = rng.range(0, `MT_CELLS - 1);
      next.gain[picked] = rng.range(0, 2047);
      write_reg(`MT_REG_GAIN_BASE + 2 * picked, 8'(next.gain[picked]));
      write_reg(`MT_REG_GAIN_BASE + 2 * picked + 1, 8'(next.gain[picked] >> 8) | 8'hF8);
      shadow.copy_from(next);
      void'(next.reg_byte(`MT_REG_GAIN_BASE + 2 * picked + 1, value, used));
      read_expect(`MT_REG_GAIN_BASE + 2 * picked + 1, value, "gain high byte");
      read_regs(`MT_REG_GAIN_BASE + 2 * picked, 2);

      // read-only, build and write-only registers
      read_expect(`MT_REG_ID, 8'h4D, "ID");
      read_regs(`MT_REG_ID, 5);
      write_reg(`MT_REG_REVISION, 8'(rng.next()));
      read_expect(`MT_REG_REVISION, `MT_REVISION_VALUE, "REVISION after a write");
      write_reg(`MT_REG_MAX_LINKS, 8'(rng.next()));
      read_expect(`MT_REG_MAX_LINKS, 8'(MAX_LINKS), "MAX_LINKS after a write");
      read_regs(`MT_REG_COMMIT_CTRL, 1);
      read_regs(`MT_REG_COUNTER_CLEAR, 1);

      // unmapped addresses take writes and read 0
      write_reg(16'h010B, 8'(rng.next()));
      read_expect(16'h010B, 8'h00, "unmapped 010B");
      write_reg(16'h0015 + rng.range(0, 2), 8'(rng.next()));
      read_regs(16'h0014, 5);
      write_reg(16'h8000 + rng.range(0, 16'h7FFF), 8'(rng.next()));
      read_regs(16'h0600 + rng.range(0, 255), 2);

      // current-address read after the last access, and the address wrap
      read_regs(`MT_REG_TAG_OFFSET, 1);
      request = new(I2C_READ_CURRENT, 0, 3);
      i2c(request);
      read_regs(16'hFFFE, 4);

      // another device address is not acknowledged, and the target answers after it
      request = new(I2C_PROBE, 0);
      i2c(request);
      read_expect(`MT_REG_HEADER, next.header, "header after another device's address");
      request = new(I2C_PROBE, 0);
      i2c(request);
      value = 8'(rng.next());
      write_reg(`MT_REG_IDLE_WORD, value);
      next.idle_word[7:0] = value;
      shadow.copy_from(next);
      read_regs(`MT_REG_IDLE_WORD, 4);
      wait_periods(20);
    endtask

    // Each fast command on a planned crossing under traffic, the crossing
    // reset both off and on the wrap
    task test_fast_commands();
      bit [7:0] codes [5] = '{`MT_FCMD_IDLE, `MT_FCMD_CROSSING_RESET, `MT_FCMD_ORBIT_RESET, `MT_FCMD_IN_LINK_RESET,
                              `MT_FCMD_OUT_LINK_RESET};
      longint at;
      bring_up(FIELD_TAG | FIELD_FLAGS);
      wait_periods(10);
      at = u_source.period_next() + 3;
      u_source.fcmd_plan[at] = `MT_FCMD_IDLE;
      u_source.fcmd_plan[at+4] = `MT_FCMD_ORBIT_RESET;
      u_source.fcmd_plan[at+8] = `MT_FCMD_CROSSING_RESET;
      u_source.fcmd_plan[at+12] = `MT_FCMD_IN_LINK_RESET;
      u_source.fcmd_plan[at+30] = `MT_FCMD_OUT_LINK_RESET;
      u_source.fcmd_plan[at+50] = codes[rng.range(0, 4)] ^ (8'h01 << rng.range(0, 7));
      u_source.fcmd_plan[at+52] = 8'h55;
      wait_periods(70);
      read_regs(`MT_REG_FCMD_INVALID_COUNT, 2);
      read_regs(`MT_REG_LINK_LOCKED_LO, 3);
      read_regs(`MT_REG_TIME_STATUS, 1);

      // an orbit reset and an input link reset on one crossing each, back to back
      at = u_source.period_next() + 3;
      u_source.fcmd_plan[at] = `MT_FCMD_ORBIT_RESET;
      u_source.fcmd_plan[at+1] = `MT_FCMD_IN_LINK_RESET;
      u_source.fcmd_plan[at+2] = `MT_FCMD_IN_LINK_RESET;
      wait_periods(30);
      read_regs(`MT_REG_LINK_LOCKED_LO, 3);

      // the counter reaches 3563 and the front end's crossing reset lands on the wrap
      u_source.bc0_at_wrap = 1'b1;
      wait_periods(`MT_CROSSINGS - u_source.crossing_next() + 20);
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);
      read_regs(`MT_REG_ORBIT_COUNT, 1);
    endtask

    // Every input link lost to zero words and found again, one at a time, in
    // a random order, half of them at a new bit offset
    task test_link_each();
      mt_tb_config next;
      int          order [$];
      int          link;
      bit [11:0]   all;
      bring_up();
      if (shadow.link_enable != 12'hFFF) begin
        next = new();
        next.copy_from(shadow);
        next.link_enable = 12'hFFF;
        write_block(next, `MT_REG_LINK_ENABLE_LO, `MT_REG_LINK_ENABLE_HI);
        shadow.copy_from(next);
        commit_and_wait();
      end
      wait_periods(20);
      all = 12'hFFF;
      for (int j = 0; j < `MT_IN_LINKS; j++) order.insert(rng.range(0, order.size()), j);
      foreach (order[i]) begin
        link = order[i];
        u_source.link_state[link] = LINK_DEAD_ZERO;
        wait_periods(active.loss_n + 4);
        read_expect(`MT_REG_LINK_LOCKED_LO, 8'(all & ~(12'd1 << link)), $sformatf("link %0d lost", link));
        read_expect(`MT_REG_LINK_LOCKED_HI, 8'((all & ~(12'd1 << link)) >> 8), $sformatf("link %0d lost", link));
        if (i % 2 == 1) u_source.slip[link] = (u_source.slip[link] + rng.range(1, 31)) % 32;
        u_source.link_state[link] = LINK_ALIVE;
        wait_periods(((active.lock_n > 3) ? active.lock_n : 3) + 6);
        read_expect(`MT_REG_LINK_LOCKED_LO, 8'(all), $sformatf("link %0d found again", link));
        read_expect(`MT_REG_LINK_LOCKED_HI, 8'(all >> 8), $sformatf("link %0d found again", link));
      end
    endtask

    // Every event counter of the status block counted, one of them to its
    // saturation, then cleared one at a time
    task test_event_counters();
      mt_tb_config next;
      longint      first;
      int          phase;
      bring_up(FIELD_TAG | FIELD_FLAGS);
      wait_periods(10);

      // strobe errors: a missing strobe, an off-phase one, then 260 doubled slots
      first = u_source.period_next() + 3;
      u_source.slot_plan[first] = SLOT_MISSING;
      u_source.slot_plan[first+6] = SLOT_OFF_PHASE;
      u_source.extra_phase_plan[first+6] = rng.range(1, 12);
      phase = rng.range(1, 12);
      for (int i = 0; i < 260; i++) begin
        u_source.slot_plan[first+12+i] = SLOT_DOUBLED;
        u_source.extra_phase_plan[first+12+i] = phase;
      end

      // invalid words and crossing resets off the wrap
      for (int i = 0; i < 5; i++) u_source.fcmd_plan[first+300+3*i] = 8'(8'h11 << (i % 2)) ^ 8'h80;
      for (int i = 0; i < 3; i++) u_source.fcmd_plan[first+320+4*i] = `MT_FCMD_CROSSING_RESET;
      wait_periods(340);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 6);

      // tag mismatches under a wrong TAG_OFFSET
      next = new();
      next.copy_from(shadow);
      next.tag_offset = (shadow.tag_offset + rng.range(1, 7)) % 16;
      write_reg(`MT_REG_TAG_OFFSET, 8'(next.tag_offset));
      shadow.copy_from(next);
      commit_and_wait();
      wait_periods(30);
      next.tag_offset = u_source.fe_delay;
      write_reg(`MT_REG_TAG_OFFSET, 8'(next.tag_offset));
      shadow.copy_from(next);
      commit_and_wait();
      wait_periods(10);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 6);

      // clears, one counter at a time
      for (int b = 0; b < 6; b++) begin
        write_reg(`MT_REG_COUNTER_CLEAR, 8'h01 << b);
        read_regs(`MT_REG_STROBE_ERR_COUNT, 6);
      end
    endtask

    // Coverage holes
    //
    // Upset counters. Pass B flips one copy of a configuration cell or of the
    // orbit counter's triplicated register for one edge at a time. The cell
    // corrects it in that edge, so each flip is one cycle with a mismatch and
    // one count. Each flip goes to the stimulus file as an upset record, so
    // the model counts it too, and a clear takes the counts back.
    task inject_upsets(int config_flips, int control_flips);
      longint at;
      int     done_before;
      int     order [$];
      upset_kind_e kinds [$];
      for (int i = 0; i < config_flips + control_flips; i++) order.push_back(i);
      soak_shuffle(order);
      foreach (order[i]) kinds.push_back((order[i] < config_flips) ? UPSET_CONFIG : UPSET_CONTROL);
      done_before = upsets_done;
      at = cycle + 2 * SLOT;
      foreach (kinds[i]) begin
        upset_plan[at] = kinds[i];
        at += rng.range(1, 3 * SLOT);
      end
      wait_cycle(at + SLOT);
      if (WITH_DUT != 0 && upsets_done - done_before != kinds.size())
        tb_log.error($sformatf("%0d upsets injected, %0d planned", upsets_done - done_before, kinds.size()));
    endtask

    task test_upset_counters();
      int config_count;
      int control_count;
      bring_up();
      wait_periods(10);
      read_counters();

      config_count  = rng.range(1, 5);
      control_count = rng.range(1, 5);
      inject_upsets(config_count, control_count);
      read_counters();

      // Flips of two cells in two cycles in a row count twice
      upset_plan[cycle + 2 * SLOT]     = UPSET_CONFIG;
      upset_plan[cycle + 2 * SLOT + 1] = UPSET_CONFIG_OTHER;
      wait_periods(4);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);

      // Clear one counter, then the other
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h10);
      read_counters();
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h20);
      read_counters();

      // Counting again after the clear, with traffic checked throughout
      inject_upsets(1, 1);
      read_counters();
      wait_periods(10);
    endtask

    // Every change between two modes, once each, in one walk that starts and
    // ends in mode 0. A mode the build cannot carry is left out, and so is
    // every change to or from it.
    task test_mode_crosses();
      int          walk [57] = '{0, 1, 2, 1, 3, 1, 4, 1, 0, 2, 3, 2, 4, 2, 0, 3, 4, 3, 0, 4, 0,
                                 5, 1, 5, 2, 5, 3, 5, 4, 5, 0,
                                 6, 1, 6, 2, 6, 3, 6, 4, 6, 5, 6, 7, 0, 7, 1, 7, 2, 7, 3, 7, 4, 7, 5, 7, 6, 0};
      int          modes [$];
      int          current;
      mt_tb_config next;
      usable_modes(modes, FIELD_MODE);
      bring_up(FIELD_MODE);
      start_mode_watch();
      current = `MT_MODE_ENCODER;
      next = new();
      for (int i = 1; i < $size(walk); i++) begin
        if (walk[i] == current || !(walk[i] inside {modes})) continue;
        next.copy_from(shadow);
        next.bc_n = fit_bc_n(rng.range(1, 16));
        walk_table(next, walk[i], FIELD_MODE);
        commit_table(next, rng.range(300, 400));
        current = walk[i];
        mixed_cells(rng.range(20, 60));
      end
      report_modes(modes);
    endtask

    // A full buffer. With P below an empty record plus one cell, a full queue
    // leaves room for no cell at all, so records are cut down to no cells.
    // Records of about three frames each keep the queue full.
    task test_threshold_full();
      mt_tb_config next;
      bring_up_threshold(FIELD_TAG);
      set_load(1.0);
      wait_periods(50);
      next = new();
      next.copy_from(shadow);
      next.payload_cap = rng.range(`MT_REC_EMPTY_W, `MT_REC_EMPTY_W + `MT_ECODE_W - 1);
      if (next.payload_cap == shadow.payload_cap) next.payload_cap = shadow.payload_cap == `MT_REC_EMPTY_W ?
          `MT_REC_EMPTY_W + 1 : `MT_REC_EMPTY_W;
      write_block(next, `MT_REG_PAYLOAD_CAP, `MT_REG_PAYLOAD_CAP + 1);
      commit_planned(next, 1'b1, 1'b1, 1'b1, 400, 1'b0, 3.0);
      wait_periods(300);
      report_stream("threshold_full");
      check_planned();
      read_back(2);
    endtask

    `include "mt_conc_tests_soak.svh"
    `include "mt_conc_tests_rules.svh"
    `include "mt_conc_tests_i2c.svh"
    `include "mt_conc_tests_upset.svh"
    `include "mt_conc_tests_encoder_b.svh"
    `include "mt_conc_tests_auto.svh"
    `include "mt_conc_tests_auto_changes.svh"
    `include "mt_conc_tests_crc.svh"
    `include "mt_conc_tests_counters.svh"
    `include "mt_conc_tests_report.svh"
    `include "mt_conc_tests_pattern.svh"
    `include "mt_conc_tests_pattern_switch.svh"
    `include "mt_conc_tests_upset_pattern.svh"
    `include "mt_conc_tests_lock_copy.svh"

    task run_test(string name);
      bit found;
      case (name)
        "encoder_long":            test_encoder_long();
        "max_code":                test_max_code();
        "zero_sum":                test_zero_sum();
        "link_loss":               test_link_loss();
        "crossing_reset_off_wrap": test_crossing_reset_off_wrap();
        "commit_live":             test_commit_live();
        "bad_table":               test_bad_table();
        "target_3564":             test_target_3564();
        "cancel":                  test_cancel();
        "write_in_window":         test_write_in_window();
        "strobe_missing":          test_strobe_missing();
        "strobe_off_phase":        test_strobe_off_phase();
        "strobe_doubled":          test_strobe_doubled();
        "relock":                  test_relock();
        "out_link_reset":          test_out_link_reset();
        "fcmd_invalid":            test_fcmd_invalid();
        "reset_mid_traffic":       test_reset_mid_traffic();
        "params":                  test_params();
        "counters":                test_counters();
        "tag_offset":              test_tag_offset();
        "best_choice_long":        test_best_choice_long();
        "stc_long":                test_stc_long();
        "repeater_long":           test_repeater_long();
        "repeater":                test_repeater();
        "mode_changes":            test_mode_changes();
        "max_code_modes":          test_max_code_modes();
        "threshold_long":          test_threshold_long();
        "threshold_poisson":       test_threshold_poisson();
        "threshold_mode_switch":   test_threshold_mode_switch();
        "threshold_shrink_p":      test_threshold_shrink_p();
        "threshold_out_link_reset": test_threshold_out_link_reset();
        "threshold_link_loss":     test_threshold_link_loss();
        "threshold_train_commits": test_threshold_train_commits();
        "latent_widths":           test_latent_widths();
        "bc_n_out_links":          test_bc_n_out_links();
        "field_edges":             test_field_edges();
        "i2c_access":              test_i2c_access();
        "fast_commands":           test_fast_commands();
        "link_each":               test_link_each();
        "event_counters":          test_event_counters();
        "upset_counters":          test_upset_counters();
        "mode_crosses":            test_mode_crosses();
        "threshold_full":          test_threshold_full();
        default: begin
          run_rules_test(name, found);
          if (!found) run_i2c_test(name, found);
          if (!found) run_upset_test(name, found);
          if (!found) run_encoder_b_test(name, found);
          if (!found) run_auto_test(name, found);
          if (!found) run_auto_changes_test(name, found);
          if (!found) run_crc_test(name, found);
          if (!found) run_counters_test(name, found);
          if (!found) run_report_test(name, found);
          if (!found) run_pattern_test(name, found);
          if (!found) run_pattern_switch_test(name, found);
          if (!found) run_upset_pattern_test(name, found);
          if (!found) run_lock_copy_test(name, found);
          if (!found) run_soak_test(name);
        end
      endcase
    endtask
  endclass
