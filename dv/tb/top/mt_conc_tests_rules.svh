// Tests of single rules of the specification at their ends and edges, included inside mt_conc_tests

    // A byte read in pass B whose masked bits the test knows as well as the model
    task read_expect_bits(int address, bit [7:0] mask, bit [7:0] value, string what);
      mt_i2c_request request;
      request = new(I2C_READ, address, 1);
      i2c(request);
      if (WITH_DUT != 0 && (request.data[0] & mask) !== (value & mask))
        tb_log.error($sformatf("%s: register %04h reads %02h, expected %02h in the bits %02h", what, address,
                               request.data[0], value & mask, mask));
    endtask

    // One byte read in pass B, returned for the test's own arithmetic. Pass A
    // has no block and returns 0.
    task read_value(int address, output bit [7:0] value);
      mt_i2c_request request;
      request = new(I2C_READ, address, 1);
      i2c(request);
      value = (WITH_DUT != 0) ? request.data[0] : 8'h00;
    endtask

    // Check status ranges
    //
    // Each setting of the range check at every value its register holds, one
    // at a time, and the payload rule of every mode at W = P and W = P + 1
    // on a table of the payload field alone (and the record pointer, or the mode
    // field of the encoder modes).
    function bit bare_table(mt_tb_config next, int mode, int cap, bit pointer);
      int bits;
      next.mode = mode;
      for (int k = 0; k < `MT_FIELDS; k++) begin
        next.field_enable[k] = 1'b0;
        next.field_start[k] = rng.range(0, 511);
      end
      next.field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
      next.field_start[`MT_FIELD_PAYLOAD] = 0;
      next.payload_cap = cap;
      bits = cap;
      if (pointer) begin
        next.field_enable[`MT_FIELD_POINTER] = 1'b1;
        next.field_start[`MT_FIELD_POINTER] = cap;
        bits += `MT_POINTER_W;
      end
      if (mode == `MT_MODE_ENCODER || mode == `MT_MODE_ENCODER_B) begin
        next.field_enable[`MT_FIELD_MODE] = 1'b1;
        next.field_start[`MT_FIELD_MODE] = bits;
        bits += `MT_MODE_W;
      end
      next.out_links = (bits + 31) / 32;
      return next.out_links <= MAX_LINKS;
    endfunction

    task expect_check(mt_tb_config next, bit [7:0] value, string what);
      write_settings(next);
      shadow.copy_from(next);
      read_expect(`MT_REG_CHECK_STATUS, value, what);
    endtask

    task test_check_ranges();
      mt_tb_config good;
      mt_tb_config next;
      int          widths [5];
      int          modes [5];
      int          count;
      bring_up();
      good = new();
      good.copy_from(shadow);
      next = new();

      // settings one at a time, every value of the register
      for (int value = 0; value < 16; value++) begin
        write_reg(`MT_REG_LATENT_WIDTH, 8'(value) | 8'(rng.next()) & 8'hF0);
        read_expect_bits(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_SETTING,
                         8'(!(value inside {[`MT_LW_MIN : `MT_LW_MAX]})) << `MT_CHECK_SETTING,
                         $sformatf("LATENT_WIDTH %0d", value));
      end
      write_reg(`MT_REG_LATENT_WIDTH, 8'(good.latent_width));
      for (int value = 0; value < 32; value++) begin
        write_reg(`MT_REG_BC_N, 8'(value) | 8'(rng.next()) & 8'hE0);
        read_expect_bits(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_SETTING,
                         8'(!(value inside {[`MT_BC_N_MIN : `MT_BC_N_MAX]})) << `MT_CHECK_SETTING,
                         $sformatf("BC_N %0d", value));
      end
      write_reg(`MT_REG_BC_N, 8'(good.bc_n));
      for (int value = 0; value < 16; value++) begin
        write_reg(`MT_REG_OUT_LINKS, 8'(value) | 8'(rng.next()) & 8'hF0);
        read_expect_bits(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_SETTING,
                         8'(!(value inside {[1 : MAX_LINKS]})) << `MT_CHECK_SETTING, $sformatf("OUT_LINKS %0d", value));
      end
      write_reg(`MT_REG_OUT_LINKS, 8'(good.out_links));
      for (int value = 0; value < 8; value++) begin
        write_reg(`MT_REG_LOCK_N, 8'(value) | 8'(rng.next()) & 8'hF8);
        read_expect_bits(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_SETTING, 8'(value == 0) << `MT_CHECK_SETTING,
                         $sformatf("LOCK_N %0d", value));
      end
      write_reg(`MT_REG_LOCK_N, 8'(good.lock_n));
      for (int value = 0; value < 8; value++) begin
        write_reg(`MT_REG_LOSS_N, 8'(value) | 8'(rng.next()) & 8'hF8);
        read_expect_bits(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_SETTING, 8'(value < 2) << `MT_CHECK_SETTING,
                         $sformatf("LOSS_N %0d", value));
      end
      write_reg(`MT_REG_LOSS_N, 8'(good.loss_n));
      for (int value = 0; value < 8; value++) begin
        write_reg(`MT_REG_MODE, 8'(value) | 8'(rng.next()) & 8'hF8);
        read_expect_bits(`MT_REG_CHECK_STATUS, 8'h01 << `MT_CHECK_MODE, 8'(value >= `MT_MODES) << `MT_CHECK_MODE,
                         $sformatf("MODE %0d", value));
      end
      write_reg(`MT_REG_MODE, 8'(good.mode));
      shadow.copy_from(good);
      read_expect(`MT_REG_CHECK_STATUS, 8'h00, "table restored");

      // the payload rule of each mode, at W = P + 1 and W = P
      next.copy_from(good);
      next.latent_width = rng.range(`MT_LW_MIN, `MT_LW_MAX);
      next.bc_n = rng.range(`MT_BC_N_MIN, `MT_BC_N_MAX);
      widths = '{`MT_LATENTS * next.latent_width, `MT_REC_EMPTY_W, `MT_BC_PAIR_W * next.bc_n, `MT_STC_PAYLOAD_W,
                 `MT_RAW_PAYLOAD_W};
      modes = '{`MT_MODE_ENCODER, `MT_MODE_THRESHOLD, `MT_MODE_BEST_CHOICE, `MT_MODE_STC, `MT_MODE_REPEATER};
      count = 0;
      foreach (modes[i]) begin
        if (!bare_table(next, modes[i], widths[i], modes[i] == `MT_MODE_THRESHOLD)) begin
          $display("check_ranges: mode %0d left out, %0d bits do not fit %0d links", modes[i], widths[i], MAX_LINKS);
          continue;
        end
        next.payload_cap = widths[i] - 1;
        expect_check(next, 8'h01 << `MT_CHECK_PAYLOAD, $sformatf("mode %0d, P one below W", modes[i]));
        next.payload_cap = widths[i];
        expect_check(next, 8'h00, $sformatf("mode %0d, P equal to W", modes[i]));
        count++;
      end
      if (MAX_LINKS >= REPEATER_MIN_LINKS && count != 5)
        tb_log.error($sformatf("check_ranges: only %0d modes fit the build", count));

      // threshold-sum without the record pointer; every mode code names a mode, so the mode
      // bit is never set (checked for all eight codes above)
      void'(bare_table(next, `MT_MODE_THRESHOLD, `MT_REC_EMPTY_W + rng.range(0, 20), 1'b0));
      expect_check(next, 8'h01 << `MT_CHECK_PAYLOAD, "threshold-sum without the record pointer");

      // a threshold-sum table at P = 68 is rejected at its target and changes nothing
      void'(bare_table(next, `MT_MODE_THRESHOLD, `MT_REC_EMPTY_W - 1, 1'b1));
      expect_check(next, 8'h01 << `MT_CHECK_PAYLOAD, "threshold-sum at P 68");
      commit_and_wait(1'b0);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, "threshold-sum at P 68 committed");

      // the super-trigger-cell mode exactly filling its payload is committed and sent
      void'(bare_table(next, `MT_MODE_STC, `MT_STC_PAYLOAD_W, 1'b0));
      if (`MT_STC_PAYLOAD_W + `MT_CNUM_W <= 32 * MAX_LINKS) begin
        next.field_enable[`MT_FIELD_TAG] = 1'b1;
        next.field_start[`MT_FIELD_TAG] = `MT_STC_PAYLOAD_W;
        next.out_links = (`MT_STC_PAYLOAD_W + `MT_CNUM_W + 31) / 32;
      end
      expect_check(next, 8'h00, "super cells at P 120 with the crossing tag");
      commit_and_wait();
      expect_committed("super cells at P 120");
      u_source.cells.kind = CELLS_RANDOM;
      wait_periods(100);
    endtask

    // Commit targets
    //
    // A target rewritten while armed, a rejected arm over an armed commit,
    // target 0 reached by a crossing reset, and the same commit fired once.
    task new_header(mt_tb_config next);
      next.copy_from(shadow);
      next.header = rng.next();
      write_reg(`MT_REG_HEADER, next.header);
      shadow.copy_from(next);
    endtask

    task test_commit_targets();
      mt_tb_config next;
      longint      first_period;
      longint      second_period;
      longint      reset_period;
      int          second;
      bit [7:0]    data [$];
      bring_up();
      next = new();

      // the armed commit keeps its target when COMMIT_TARGET is written again
      new_header(next);
      commit(1200, first_period);
      second = (u_source.crossing_next() + 250) % CROSSINGS;
      second_period = u_source.period_of_crossing(second);
      if (second_period >= first_period) $fatal(1, "rewritten target %0d not ahead of the armed one", second);
      data.push_back(8'(second));
      data.push_back(8'(second >> 8));
      write_bytes(`MT_REG_COMMIT_TARGET_LO, data);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 2);
      wait_cycle(u_source.phase0_of(second_period) + L + SLOT);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_ARMED, "after the rewritten target passed");
      wait_cycle(u_source.phase0_of(first_period) + L + SLOT);
      activate(u_source.phase0_of(first_period) + L, shadow);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, "after the armed target");
      wait_periods(20);

      // an arm with a target of 3564 or more drops the armed commit
      new_header(next);
      commit(500, first_period);
      arm(rng.range(CROSSINGS, 4095));
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_TARGET, "rejected arm over an armed commit");
      wait_cycle(u_source.phase0_of(first_period) + L + SLOT);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_TARGET, "after the dropped target");
      wait_periods(20);

      // target 0, reached by a crossing reset off the wrap
      new_header(next);
      reset_period = u_source.period_next() + 300;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_CROSSING_RESET;
      arm(0);
      if (cycle + 4 * SLOT > u_source.phase0_of(reset_period)) $fatal(1, "commit to crossing 0 armed too late");
      wait_cycle(u_source.phase0_of(reset_period) + L + SLOT);
      activate(u_source.phase0_of(reset_period) + L, shadow);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, "target 0 by a crossing reset");
      read_regs(`MT_REG_OFF_WRAP_COUNT, 1);

      // a commit that fired does not fire again when the counter returns to 0
      new_header(next);
      reset_period = u_source.period_next() + 20;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_CROSSING_RESET;
      wait_cycle(u_source.phase0_of(reset_period) + L + SLOT);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, "no second firing");
      commit_and_wait();
      wait_periods(20);
    endtask

    // Counters at their ends
    //
    // Invalid fast commands, crossing resets off the wrap and tag mismatches
    // each past 255, the orbit counter past 255 by a run of crossing resets,
    // clears from saturation, then a reset with a crossing reset on its first
    // token, which counts nothing.
    task test_counters_saturate();
      mt_tb_config next;
      bit [7:0]    orbit_before;
      bit [7:0]    orbit_after;
      longint      period;
      longint      release_at;
      int          resets;
      bring_up();
      wait_periods(10);

      // invalid words on 270 crossings in a row
      repeat (270) u_source.fcmd_queue.push_back(rng.chance(50) ? 8'h5A : 8'(rng.range(16'h01, 16'h0E)));
      wait_periods(290);
      read_expect(`MT_REG_FCMD_INVALID_COUNT, 8'd255, "invalid fast commands saturated");

      // 270 crossing resets in a row: each crossing is number 0, off the wrap
      read_value(`MT_REG_ORBIT_COUNT, orbit_before);
      resets = 270;
      repeat (resets) u_source.fcmd_queue.push_back(`MT_FCMD_CROSSING_RESET);
      wait_periods(resets + 20);
      read_value(`MT_REG_ORBIT_COUNT, orbit_after);
      if (WITH_DUT != 0 && orbit_after != 8'(orbit_before + resets))
        tb_log.error($sformatf("orbit counter %0d after %0d crossings numbered 0 from %0d, expected %0d", orbit_after,
                               resets, orbit_before, 8'(orbit_before + resets)));
      read_expect(`MT_REG_OFF_WRAP_COUNT, 8'd255, "crossing resets off the wrap saturated");

      // tag mismatches on every crossing under a wrong TAG_OFFSET
      next = new();
      next.copy_from(shadow);
      next.tag_offset = (shadow.tag_offset + rng.range(1, 7)) % 16;
      write_reg(`MT_REG_TAG_OFFSET, 8'(next.tag_offset));
      shadow.copy_from(next);
      commit_and_wait();
      wait_periods(280);
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'd255, "tag mismatches saturated");
      read_regs(`MT_REG_STROBE_ERR_COUNT, 6);

      // clears from 255, while the counted events have stopped
      write_reg(`MT_REG_COUNTER_CLEAR, (8'h01 << `MT_CLEAR_FCMD_INVALID) | (8'h01 << `MT_CLEAR_OFF_WRAP));
      read_expect(`MT_REG_FCMD_INVALID_COUNT, 8'd0, "invalid fast commands cleared from 255");
      read_expect(`MT_REG_OFF_WRAP_COUNT, 8'd0, "crossing resets off the wrap cleared from 255");
      read_regs(`MT_REG_STROBE_ERR_COUNT, 6);

      // a reset clears every counter; a crossing reset on the first token is not counted
      period = u_source.period_next() + 30;
      release_at = u_source.phase0_of(period) - 2;
      u_source.fcmd_plan[period+1] = `MT_FCMD_CROSSING_RESET;
      reset_block(release_at - rng.range(3, 40), release_at);
      shadow.set_reset();
      active.set_reset();
      wait_periods(20);
      read_expect(`MT_REG_OFF_WRAP_COUNT, 8'd0, "crossing reset on the first token after reset");
      read_expect(`MT_REG_ORBIT_COUNT, 8'd0, "orbit counter after the first token");
      read_expect(`MT_REG_FCMD_INVALID_COUNT, 8'd0, "invalid fast commands after reset");
      read_regs(`MT_REG_STROBE_ERR_COUNT, 6);
      read_regs(`MT_REG_LINK_LOCKED_LO, 4);
    endtask

    // Training frames at the ends of TRAIN_COUNT
    //
    // 255 training frames, with a commit inside them that sets a new count,
    // which must not change the training in progress. Then the new count and
    // a count of 1.
    task test_train_count_edges();
      mt_tb_config next;
      longint      target_period;
      longint      reset_period;
      int          target;
      bring_up();
      wait_periods(10);
      next = new();
      next.copy_from(shadow);
      next.train_count = 255;
      next.train_word = rng.next();
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      write_block(next, `MT_REG_TRAIN_WORD, `MT_REG_TRAIN_WORD + 3);
      shadow.copy_from(next);
      commit_and_wait();

      // the reset 150 crossings before a commit of a count of 2 to 4
      next.train_count = rng.range(2, 4);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      shadow.copy_from(next);
      target = (u_source.crossing_next() + 450) % CROSSINGS;
      target_period = u_source.period_of_crossing(target);
      reset_period = target_period - 150;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_OUT_LINK_RESET;
      arm(target);
      if (cycle + 4 * SLOT > u_source.phase0_of(target_period)) $fatal(1, "commit to crossing %0d armed too late", target);
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      wait_cycle(u_source.phase0_of(reset_period + 255) + L + 3 * SLOT);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, "commit inside training");

      // the new count
      u_source.fcmd_plan[u_source.period_next()+3] = `MT_FCMD_OUT_LINK_RESET;
      wait_periods(20);

      // a count of 1, twice in a row
      next.train_count = 1;
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      shadow.copy_from(next);
      commit_and_wait();
      reset_period = u_source.period_next() + 3;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_OUT_LINK_RESET;
      u_source.fcmd_plan[reset_period+1] = `MT_FCMD_OUT_LINK_RESET;
      u_source.fcmd_plan[reset_period+5] = `MT_FCMD_OUT_LINK_RESET;
      wait_periods(20);
      read_regs(`MT_REG_TRAIN_COUNT, 1);
    endtask

    // Relock at every phase: late by 1 to 6 cycles, each followed by the
    // early relock back, at phase 13 - q, with the latency checked after each
    task test_relock_each_q();
      int late [$];
      bring_up(FIELD_TAG | FIELD_FLAGS);
      latency_reset();
      latency_from = cycle;
      wait_periods(40);
      report_latency("before the relocks");
      for (int q = 1; q <= 6; q++) late.insert(rng.range(0, late.size()), q);
      foreach (late[i]) begin
        u_source.shift_plan[u_source.period_next()+2] = late[i];
        wait_periods(30);
        latency_reset();
        wait_periods(40);
        report_latency($sformatf("after a relock at phase %0d", late[i]));
        read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
        read_expect(`MT_REG_TIME_STATUS, 8'h01, $sformatf("slot phase locked after a relock at phase %0d", late[i]));

        u_source.shift_plan[u_source.period_next()+2] = 0;
        wait_periods(30);
        latency_reset();
        wait_periods(40);
        report_latency($sformatf("after a relock at phase %0d", `MT_SLOT_CYCLES - late[i]));
        read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      end
      read_regs(`MT_REG_COMMIT_STATUS, 1);
    endtask

    // Lock and loss at the ends of LOCK_N and LOSS_N
    //
    // At LOCK_N 1 with LOSS_N 2, at LOCK_N 7 with LOSS_N 7, and at a random
    // pair: links moved to offsets 0, 1 and 31, missing strobes, a disabled
    // link that dies, and an input link reset. Lock flags are read only once
    // every link has settled, and the model gives them.
    task test_lock_edges();
      mt_tb_config next;
      int          links [$];
      int          settings [3][2];
      int          disabled;
      int          settle;
      longint      first;
      bring_up();
      for (int j = 0; j < `MT_IN_LINKS; j++) links.insert(rng.range(0, links.size()), j);
      settings = '{'{1, 2}, '{7, 7}, '{rng.range(1, 7), rng.range(2, 7)}};
      next = new();
      foreach (settings[s]) begin
        next.copy_from(shadow);
        next.lock_n = settings[s][0];
        next.loss_n = settings[s][1];
        disabled = links[(4 + s) % `MT_IN_LINKS];
        next.link_enable = 12'hFFF & ~(12'd1 << disabled);
        write_block(next, `MT_REG_LINK_ENABLE_LO, `MT_REG_LOSS_N);
        shadow.copy_from(next);
        commit_and_wait();
        settle = next.lock_n + next.loss_n + 10;
        wait_periods(settle);
        read_regs(`MT_REG_LINK_LOCKED_LO, 2);

        // offsets 0, 1 and 31
        u_source.slip[links[0]] = 0;
        u_source.slip[links[1]] = 1;
        u_source.slip[links[2]] = 31;
        wait_periods(settle);
        read_regs(`MT_REG_LINK_LOCKED_LO, 2);

        // one missing strobe, then two and three in a row
        first = u_source.period_next() + 3;
        u_source.slot_plan[first] = SLOT_MISSING;
        u_source.slot_plan[first+settle] = SLOT_MISSING;
        u_source.slot_plan[first+settle+1] = SLOT_MISSING;
        for (int i = 0; i < 3; i++) u_source.slot_plan[first+2*settle+i] = SLOT_MISSING;
        wait_periods(3 * settle + 6);
        read_regs(`MT_REG_LINK_LOCKED_LO, 2);
        read_regs(`MT_REG_STROBE_ERR_COUNT, 1);

        // the disabled link dies: it unlocks and flags nothing
        u_source.link_state[disabled] = LINK_DEAD_ZERO;
        wait_periods(settle);
        read_expect(`MT_REG_LINK_LOCKED_LO, 8'(12'hFFF & ~(12'd1 << disabled)), "disabled link dead");
        read_expect(`MT_REG_LINK_LOCKED_HI, 8'((12'hFFF & ~(12'd1 << disabled)) >> 8), "disabled link dead");
        u_source.link_state[disabled] = LINK_ALIVE;
        wait_periods(settle);

        // an input link reset restarts every search
        u_source.fcmd_plan[u_source.period_next()+3] = `MT_FCMD_IN_LINK_RESET;
        wait_periods(settle);
        read_regs(`MT_REG_LINK_LOCKED_LO, 2);
        foreach (links[i]) if (i < 3) u_source.slip[links[i]] = rng.range(0, 31);
        wait_periods(settle);
      end
    endtask

    // The counter wrap with a front end delay of 8 to 15 crossings, TAG_OFFSET
    // set to match, and a commit on crossing 3563
    task test_tag_wrap();
      mt_tb_config next;
      longint      target_period;
      u_source.fe_delay = rng.range(8, 15);
      u_source.bc0_at_wrap = 1'b1;
      bring_up(FIELD_TAG);
      wait_periods(20);
      write_reg(`MT_REG_COUNTER_CLEAR, (8'h01 << `MT_CLEAR_TAG_MISMATCH) | (8'h01 << `MT_CLEAR_OFF_WRAP));
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'd0, "tag mismatches cleared");
      next = new();
      next.copy_from(shadow);
      next.header = rng.next();
      write_reg(`MT_REG_HEADER, next.header);
      shadow.copy_from(next);
      // The arm and the read of its status take about 250 crossings, so a
      // target closer than that is left for the next orbit.
      while ((CROSSINGS - 1 - u_source.crossing_next() + CROSSINGS) % CROSSINGS < 400) wait_periods(20);
      target_period = u_source.period_of_crossing(CROSSINGS - 1);
      arm(CROSSINGS - 1);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_ARMED, "armed for crossing 3563");
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, "commit on crossing 3563");
      wait_periods(u_source.fe_delay + 40);
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'd0, $sformatf("tags across the wrap, TAG_OFFSET %0d", u_source.fe_delay));
      read_expect(`MT_REG_OFF_WRAP_COUNT, 8'd0, "crossing reset on the wrap");
      read_regs(`MT_REG_ORBIT_COUNT, 1);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
    endtask

    // Strobe errors in the threshold-sum mode: the records of the crossings
    // concerned carry the strobe error flag, and a missing crossing's record
    // has no cells and the link error flag
    task test_threshold_strobes();
      longint first;
      int     phase;
      bring_up_threshold(FIELD_TAG);
      set_load(0.8);
      wait_periods(60);
      first = u_source.period_next() + 3;
      u_source.slot_plan[first] = SLOT_MISSING;
      for (int i = 0; i < 2; i++) u_source.slot_plan[first+20+i] = SLOT_MISSING;
      for (int i = 0; i < 3; i++) u_source.slot_plan[first+40+i] = SLOT_MISSING;
      u_source.slot_plan[first+60] = SLOT_OFF_PHASE;
      u_source.extra_phase_plan[first+60] = rng.range(1, 12);
      phase = rng.range(1, 12);
      for (int i = 0; i < 3; i++) begin
        u_source.slot_plan[first+70+i] = SLOT_DOUBLED;
        u_source.extra_phase_plan[first+70+i] = phase;
      end
      wait_periods(120);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);

      // a late relock under records
      u_source.shift_plan[u_source.period_next()+2] = rng.range(1, 6);
      wait_periods(60);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      read_regs(`MT_REG_TIME_STATUS, 1);
      report_stream("threshold_strobes");
      check_planned();
    endtask

    // Strobes at another phase of the slot that a locking or relocking strobe
    // starts, which owns no token: each is counted and flags no crossing.
    // The extra strobe of a doubled slot lands in that slot at power-up, after
    // a reset in mid-run and after a relock, where it lands past the old slot
    // and so does not stop the relock.
    task test_lock_slot_strobes();
      longint period;
      longint release_at;
      int     late;
      u_source.slot_plan[0] = SLOT_DOUBLED;
      u_source.extra_phase_plan[0] = rng.range(1, 12);
      bring_up(FIELD_TAG | FIELD_FLAGS);
      read_expect(`MT_REG_STROBE_ERR_COUNT, 8'd1, "second strobe in the locking slot at power-up");
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h01 << `MT_CLEAR_STROBE_ERR);
      wait_periods(20);

      // the fourth late strobe relocks; its slot carries a second strobe
      late = rng.range(1, 6);
      period = u_source.period_next() + 2;
      u_source.shift_plan[period] = late;
      u_source.slot_plan[period+3] = SLOT_DOUBLED;
      u_source.extra_phase_plan[period+3] = rng.range(`MT_SLOT_CYCLES - late, `MT_SLOT_CYCLES - 1);
      wait_periods(40);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      read_expect(`MT_REG_TIME_STATUS, 8'h01, "slot phase locked after the relock");
      wait_periods(20);

      // a reset in mid-run, and the locking strobe's slot doubled
      period = u_source.period_next() + 30;
      release_at = u_source.phase0_of(period) - 2;
      u_source.slot_plan[period] = SLOT_DOUBLED;
      u_source.extra_phase_plan[period] = rng.range(1, 12);
      reset_block(release_at - rng.range(3, 40), release_at);
      shadow.set_reset();
      active.set_reset();
      wait_periods(20);
      read_expect(`MT_REG_STROBE_ERR_COUNT, 8'd1, "second strobe in the locking slot after a reset");
      read_regs(`MT_REG_TIME_STATUS, 1);
      wait_periods(20);
    endtask

    // A reset in the threshold-sum mode during training, with records queued
    // before the output link reset: the owed truncation flag is dropped, the
    // training ends and the buffer is empty when the mode is entered again.
    task test_threshold_reset();
      mt_tb_config next;
      mt_tb_config reset_table;
      longint      period;
      longint      lock_period;
      longint      release_at;
      int          train;
      bring_up_threshold(FIELD_TAG);

      // a longer training, committed under a light load so that no record is cut
      set_load(0.3);
      wait_periods(60);
      next = new();
      next.copy_from(shadow);
      next.train_count = rng.range(6, 12);
      write_block(next, `MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_COUNT);
      commit_planned(next, 1'b0, 1'b0, 1'b0);
      train = active.train_count;
      set_load(1.1);
      wait_periods(100);

      // output link reset, then the block reset after its second training frame
      period = u_source.period_next() + 3;
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      watch.plan_skip(u_source.phase0_of(period) + L, u_source.phase0_of(period + train - 1) + L);
      lock_period = period + train + 20;
      release_at = u_source.phase0_of(lock_period) - 2;
      reset_table = new();
      watch.plan_table(u_source.phase0_of(period + 1) + L + 1, reset_table);
      watch.plan_check(u_source.phase0_of(lock_period + 1) + L, 1'b0, 1'b0);
      reset_block(u_source.phase0_of(period + 1) + L + rng.range(1, SLOT), release_at);
      shadow.set_reset();
      active.set_reset();
      wait_periods(20);
      read_regs(`MT_REG_COMMIT_STATUS, 2);

      // back into the mode from the reset values
      next = new();
      draw_threshold_table(next, FIELD_TAG);
      write_settings(next);
      write_thresholds(next);
      commit_planned(next, 1'b0, 1'b1, 1'b1, 400, 1'b0, 0.9);
      wait_periods(100);
      report_stream("threshold_reset");
      check_planned();
    endtask

    // An early relock passes over one crossing number. A commit armed for
    // that number waits for the next time the counter reaches it, which a
    // second crossing reset brings 34 crossings later.
    //
    // With the strobe early by e from period p0 on, the slots of periods p0 to
    // p0 + 3 each carry one strobe at phase 13 - e, so the strobe of period
    // p0 + 4 relocks and period p0 + 5 carries the next token. The crossing
    // reset on period r numbers period p0 + 4 as p0 + 4 - r.
    task test_commit_passed_over();
      mt_tb_config next;
      longint      reset_period;
      longint      shift_period;
      longint      again;
      int          target;
      bring_up(FIELD_TAG | FIELD_FLAGS);
      wait_periods(10);
      while (u_source.crossing_next() > CROSSINGS - 400 || u_source.crossing_next() < 100) wait_periods(100);
      next = new();
      next.copy_from(shadow);
      next.header = rng.next();
      write_reg(`MT_REG_HEADER, next.header);
      shadow.copy_from(next);

      reset_period = u_source.period_next() + 300;
      shift_period = reset_period + 30;
      target = shift_period + 4 - reset_period;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_CROSSING_RESET;
      u_source.shift_plan[shift_period] = -rng.range(1, 6);
      arm(target);
      if (cycle + 4 * SLOT > u_source.phase0_of(reset_period)) $fatal(1, "commit to crossing %0d armed too late", target);
      wait_cycle(u_source.phase0_of(shift_period + 40) + L);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_ARMED, "target passed over by an early relock");
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);

      // the counter reaches the target again after a second crossing reset
      again = u_source.period_next() + 20;
      u_source.fcmd_plan[again] = `MT_FCMD_CROSSING_RESET;
      wait_cycle(u_source.phase0_of(again + target) + L + SLOT);
      activate(u_source.phase0_of(again + target) + L, shadow);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, "commit on the target reached again");
      wait_periods(20);
    endtask

    // Relocks in the threshold-sum mode with records queued. The early relock
    // passes over the crossing of the fourth period after the change (see
    // test_commit_passed_over), which has no token and so no record. The
    // stream readers are told to step over its number.
    task test_threshold_relock();
      int late;
      int early;
      bring_up_threshold(FIELD_TAG);
      set_load(1.0);
      wait_periods(100);
      late = rng.range(1, 6);
      u_source.shift_plan[u_source.period_next()+2] = late;
      wait_periods(60);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      early = rng.range(1, 6);
      u_source.shift_plan[u_source.period_next()+2] = late - early;
      watch.expected_meter.passed_over[(u_source.crossing_next() + 6) % CROSSINGS] = 1'b1;
      watch.block_meter.passed_over[(u_source.crossing_next() + 6) % CROSSINGS] = 1'b1;
      wait_periods(60);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 1);
      read_regs(`MT_REG_TIME_STATUS, 1);
      report_stream("threshold_relock");
      check_planned();
    endtask

    // Upset report in the table check
    //
    // A table with every field kind on, then the report entry moved over each
    // other field, across the end of the enabled links and wholly past them,
    // each refused at its commit, and a disabled entry over a field, which is
    // accepted. Then two valid tables: the report in the last four bits of the
    // last link with the CRC in the low half of that link, and the report
    // right below a CRC that fills the last half word.
    function void full_table(mt_tb_config next);
      int fixed;
      int most;
      int links;
      next.mode = `MT_MODE_ENCODER;
      foreach (next.field_enable[k]) next.field_enable[k] = 1'b1;
      fixed = 0;
      for (int k = 0; k < `MT_FIELDS; k++) if (k != `MT_FIELD_PAYLOAD) fixed += next.field_width(k);
      most = (32 * MAX_LINKS - fixed) / `MT_LATENTS;
      next.latent_width = rng.range(`MT_LW_MIN, (most < `MT_LW_MAX) ? most : `MT_LW_MAX);
      next.payload_cap = `MT_LATENTS * next.latent_width;
      links = (fixed + next.payload_cap + 31) / 32;
      for (int tries = 0; !spread_fields(next, rng.range(links, (links < MAX_LINKS) ? links + 1 : links)); tries++)
        if (tries == 200) $fatal(1, "report_table_check: no table with every field fits %0d links", MAX_LINKS);
    endfunction

    // The other fields below the last link, and the CRC and report in it
    function void report_edge_table(mt_tb_config next, bit below_crc);
      int order [$];
      int optional [$];
      int total;
      int least;
      int pick;
      next.field_enable[`MT_FIELD_CRC] = 1'b1;
      next.field_enable[`MT_FIELD_REPORT] = 1'b1;
      for (int k = 0; k < `MT_FIELD_PAYLOAD; k++)
        if (next.field_enable[k] && k != `MT_FIELD_MODE) optional.push_back(k);
      forever begin
        total = 0;
        for (int k = 0; k < `MT_FIELD_CRC; k++) if (next.field_enable[k]) total += next.field_width(k);
        least = (total + 31) / 32 + 1;
        if (least <= MAX_LINKS) break;
        if (optional.size() > 0) begin
          pick = rng.range(0, optional.size() - 1);
          next.field_enable[optional[pick]] = 1'b0;
          optional.delete(pick);
        end else begin
          next.latent_width = `MT_LW_MIN;
          next.payload_cap = `MT_LATENTS * `MT_LW_MIN;
        end
      end
      for (int k = 0; k < `MT_FIELD_CRC; k++) begin
        if (next.field_enable[k]) order.insert(rng.range(0, order.size()), k);
        else next.field_start[k] = rng.range(0, 511);
      end
      next.out_links = rng.range(least, MAX_LINKS);
      if (!next.lay_out(rng, order, next.out_links - 1, 50, -1, 1'b0, 1'b0))
        $fatal(1, "report_table_check: %0d bits of fields do not fit %0d links", total, next.out_links - 1);
      if (below_crc) begin
        next.field_start[`MT_FIELD_CRC] = 32 * next.out_links - CRC_ALIGN;
        next.field_start[`MT_FIELD_REPORT] = 32 * next.out_links - CRC_ALIGN - REPORT_BITS;
      end else begin
        next.field_start[`MT_FIELD_CRC] = 32 * (next.out_links - 1);
        next.field_start[`MT_FIELD_REPORT] = 32 * next.out_links - REPORT_BITS;
      end
      if (next.check_status(MAX_LINKS) != 8'h00)
        $fatal(1, "report_table_check: edge table fails the table check (%02h)", next.check_status(MAX_LINKS));
    endfunction

    task report_refuse(mt_tb_config good, mt_tb_config bad, string what);
      bit [7:0] check;
      check = bad.check_status(MAX_LINKS);
      $display("report_table_check: %s, CHECK_STATUS %02h", what, check);
      write_block(bad, `MT_REG_REPORT_FIELD, `MT_REG_REPORT_FIELD + 1);
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, check, what);
      commit_and_wait(1'b0, 250);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_REJECTED_CHECK, what);
      write_block(good, `MT_REG_REPORT_FIELD, `MT_REG_REPORT_FIELD + 1);
      shadow.copy_from(good);
    endtask

    // Frames checked by the CRC monitor with the field at start, counted
    // over `periods` periods of traffic after a commit of next
    task report_edge_run(mt_tb_config next, int periods, string what);
      int start;
      int earlier;
      start = next.field_start[`MT_FIELD_CRC];
      wait_cycle(cycle + CRC_LAG + 2 * SLOT);
      earlier = crc_frames_at.exists(start) ? crc_frames_at[start] : 0;
      $display("report_table_check: %s over %0d links, report at bit %0d, CRC at bit %0d", what, next.out_links,
               next.field_start[`MT_FIELD_REPORT], start);
      commit_table(next, 300);
      expect_committed(what);
      wait_periods(periods);
      wait_cycle(cycle + CRC_LAG + 2 * SLOT);
      if (WITH_DUT != 0 && (crc_frames_at.exists(start) ? crc_frames_at[start] : 0) - earlier < periods - 10)
        tb_log.error($sformatf("report_table_check: %s, %0d frames checked with the CRC at bit %0d, fewer than %0d",
                               what, (crc_frames_at.exists(start) ? crc_frames_at[start] : 0) - earlier, start,
                               periods - 10));
    endtask

    task test_report_table_check();
      mt_tb_config good;
      mt_tb_config bad;
      mt_tb_config next;
      int          start;
      bit [7:0]    check;
      bring_up(FIELD_TAG);
      good = new();
      good.copy_from(shadow);
      full_table(good);
      commit_table(good, 300);
      expect_committed("every field kind enabled");
      wait_periods(20);
      bad = new();

      // over each other kind, inside the enabled links
      for (int k = 0; k < `MT_FIELDS; k++) begin
        if (k == `MT_FIELD_REPORT) continue;
        bad.copy_from(good);
        do start = good.field_start[k] + rng.range(1 - REPORT_BITS, good.field_width(k) - 1);
        while (start < 0 || start + REPORT_BITS > 32 * good.out_links);
        bad.field_start[`MT_FIELD_REPORT] = start;
        if (bad.check_status(MAX_LINKS) != 8'h01 << `MT_CHECK_OVERLAP)
          $fatal(1, "report_table_check: report at bit %0d over field %0d gives %02h", start, k,
                 bad.check_status(MAX_LINKS));
        report_refuse(good, bad, $sformatf("report at bit %0d over field %0d", start, k));
      end

      // across the end of the last enabled link, then past it
      bad.copy_from(good);
      start = 32 * good.out_links - rng.range(1, REPORT_BITS - 1);
      bad.field_start[`MT_FIELD_REPORT] = start;
      check = bad.check_status(MAX_LINKS);
      if (!check[`MT_CHECK_OUTSIDE])
        $fatal(1, "report_table_check: report at bit %0d of %0d links is not outside", start, good.out_links);
      report_refuse(good, bad, $sformatf("report at bit %0d across the end of %0d links", start, good.out_links));
      bad.copy_from(good);
      start = rng.range(32 * good.out_links, (1 << `MT_START_W) - 1);
      bad.field_start[`MT_FIELD_REPORT] = start;
      if (bad.check_status(MAX_LINKS) != 8'h01 << `MT_CHECK_OUTSIDE)
        $fatal(1, "report_table_check: report at bit %0d past %0d links gives %02h", start, good.out_links,
               bad.check_status(MAX_LINKS));
      report_refuse(good, bad, $sformatf("report at bit %0d past %0d links", start, good.out_links));

      // a disabled entry over the payload is no overlap
      bad.copy_from(good);
      bad.field_enable[`MT_FIELD_REPORT] = 1'b0;
      bad.field_start[`MT_FIELD_REPORT] = good.field_start[`MT_FIELD_PAYLOAD] + rng.range(0, good.payload_cap - 1);
      write_block(bad, `MT_REG_REPORT_FIELD, `MT_REG_REPORT_FIELD + 1);
      shadow.copy_from(bad);
      read_expect(`MT_REG_CHECK_STATUS, 8'h00, "disabled report over the payload");
      write_block(good, `MT_REG_REPORT_FIELD, `MT_REG_REPORT_FIELD + 1);
      shadow.copy_from(good);

      // the two edge tables, with traffic
      next = new();
      next.copy_from(good);
      report_edge_table(next, 1'b0);
      report_edge_run(next, 100, "report in the last four bits");
      next.copy_from(good);
      report_edge_table(next, 1'b1);
      report_edge_run(next, 100, "report below the CRC");
    endtask

    task run_rules_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "check_ranges":       test_check_ranges();
        "commit_targets":     test_commit_targets();
        "counters_saturate":  test_counters_saturate();
        "train_count_edges":  test_train_count_edges();
        "relock_each_q":      test_relock_each_q();
        "lock_edges":         test_lock_edges();
        "tag_wrap":           test_tag_wrap();
        "threshold_strobes":  test_threshold_strobes();
        "lock_slot_strobes":  test_lock_slot_strobes();
        "threshold_reset":    test_threshold_reset();
        "commit_passed_over": test_commit_passed_over();
        "threshold_relock":   test_threshold_relock();
        "report_table_check": test_report_table_check();
        default:              found = 1'b0;
      endcase
    endtask
