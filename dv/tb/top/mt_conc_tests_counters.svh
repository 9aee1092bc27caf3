// Frame counter and output self-check tests, included inside mt_conc_tests

    // Frame counters in FRAME_COUNTER_CLEAR bit order. The first four count
    // the error flag of their own index.
    localparam int FRAME_COUNTERS = `MT_FRAME_COUNTERS;
    localparam int CRC_COUNTER = `MT_FRAME_CLEAR_CRC_MISMATCH;
    localparam int COUNTER_MAX = (1 << `MT_FRAME_COUNTER_W) - 1;
    localparam int COUNT_DELAY = `MT_FRAME_EVENT_DELAY;
    localparam int COUNT_PHASE = (L + COUNT_DELAY) % SLOT;
    localparam int TAKE_DELAY = 6;
    localparam int BYTE_CYCLES = 9 * 2 * `MT_I2C_MIN_PHASE;
    localparam int CLEAR_LEAD = 1200;
    localparam int SELF_CHECK_DELAY = 2;
    localparam int MEETING_PHASES [9] = '{10, 11, 12, 0, 1, 2, 3, 4, 9};
    localparam bit [`MT_FRAME_COUNTERS-1:0] ALL_COUNTERS = '1;

    string counter_names [FRAME_COUNTERS] = '{"LINK_ERR_FRAMES", "ZERO_SUM_FRAMES", "TRUNC_FRAMES",
                                              "STROBE_ERR_FRAMES", "CRC_MISMATCH"};

    function int counter_low(int counter);
      return `MT_REG_LINK_ERR_FRAMES_LO + 2 * counter;
    endfunction

    // Slot phases under the current strobe grid
    function int slot_phase(longint at);
      longint base;
      base = u_source.phase0_of(u_source.period_next());
      return int'(((at - base) % SLOT + SLOT) % SLOT);
    endfunction

    function longint next_at_phase(longint from, int phase);
      return from + (phase - slot_phase(from) + SLOT) % SLOT;
    endfunction

    // Frames counted after cycle `after` and seen by a byte taken in cycle
    // `take`, when every frame of that stretch counts
    function int count_cycles(longint after, longint take);
      int total;
      total = 0;
      for (longint x = next_at_phase(after + 1, COUNT_PHASE); x < take; x += SLOT) total++;
      return total;
    endfunction

    // A write presented at phase 10 to 2 is held until phase 3
    function longint clear_applied(longint presented);
      int phase;
      phase = slot_phase(presented);
      if (phase >= 3 && phase <= 9) return presented;
      return next_at_phase(presented, 3);
    endfunction

    // Tally of the counters from the model's frames, kept by pass B. A frame
    // counts from cycle S + 4 on, after the last clear of its counter.
    bit [FRAME_BITS-1:0] tally_frames [longint];
    longint              tally_table_from [$];
    mt_tb_config         tally_tables [$];
    bit                  tally_training [longint];
    bit [FRAME_BITS-1:0] tally_flips [longint];
    int                  tally_flip_delay [longint];
    longint              tally_since [FRAME_COUNTERS];
    int                  tally_latch [FRAME_COUNTERS];
    int                  tally_checks = 0;
    bit                  tally_loaded = 1'b0;

    task load_tally_frames();
      string               path;
      int                  fd;
      string               line;
      string               words [$];
      bit [FRAME_BITS-1:0] frame;
      if (WITH_DUT == 0 || tally_loaded) return;
      if (!$value$plusargs("expected=%s", path)) path = "expected.txt";
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot read the expected file %s", path);
      while (!$feof(fd)) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        mt_tb_log::split(line, words);
        if (words.size() != 2 + MAX_LINKS || words[0] != "frame") continue;
        frame = '0;
        for (int k = 0; k < MAX_LINKS; k++) frame[32*k+:32] = words[2+k].atohex();
        tally_frames[words[1].atoi()] = frame;
      end
      $fclose(fd);
      tally_loaded = 1'b1;
    endtask

    function void note_table(longint from, mt_tb_config layout);
      mt_tb_config copy;
      copy = new();
      copy.copy_from(layout);
      tally_table_from.push_back(from);
      tally_tables.push_back(copy);
    endfunction

    function mt_tb_config table_at(longint at);
      mt_tb_config found;
      found = null;
      foreach (tally_table_from[i]) if (tally_table_from[i] <= at) found = tally_tables[i];
      return found;
    endfunction

    function bit [FRAME_BITS-1:0] links_mask(int links);
      bit [FRAME_BITS-1:0] mask;
      mask = '0;
      for (int b = 0; b < 32 * links; b++) mask[b] = 1'b1;
      return mask;
    endfunction

    // A flip spoils the CRC on the link in a data frame with the field on,
    // when it is inside the enabled links, which the CRC covers
    function bit flip_spoils(longint at);
      mt_tb_config layout;
      layout = table_at(at);
      return tally_flips.exists(at) && !tally_training.exists(at) && layout != null &&
             layout.field_enable[`MT_FIELD_CRC] && (tally_flips[at] & links_mask(layout.out_links)) != '0;
    endfunction

    // The self-check reads the output register in S + 2
    function bit flip_counts(longint at);
      return flip_spoils(at) && tally_flip_delay[at] <= SELF_CHECK_DELAY;
    endfunction

    // Value of a counter as a byte taken in cycle `take` reads it, or 0 when a
    // frame of the stretch leaves its flags unknown (no flags field)
    function bit tally_value(int counter, longint take, output int value);
      mt_tb_config layout;
      int          flags;
      value = 0;
      foreach (tally_frames[at]) begin
        if (at + COUNT_DELAY <= tally_since[counter] || at + COUNT_DELAY >= take) continue;
        if (tally_training.exists(at)) continue;
        if (counter == CRC_COUNTER) begin
          value += flip_counts(at);
          continue;
        end
        layout = table_at(at);
        if (layout == null || !layout.field_enable[`MT_FIELD_FLAGS]) return 1'b0;
        flags = layout.field_value(tally_frames[at], `MT_FIELD_FLAGS);
        value += flags[counter];
      end
      if (value > COUNTER_MAX) value = COUNTER_MAX;
      return 1'b1;
    endfunction

    function void tally_restart(longint at, bit [`MT_FRAME_COUNTERS-1:0] counters);
      for (int k = 0; k < FRAME_COUNTERS; k++) if (counters[k]) tally_since[k] = at;
    endfunction

    // A reset clears every counter and its latched high byte
    function void tally_reset(longint at);
      mt_tb_config layout;
      layout = new();
      tally_restart(at, ALL_COUNTERS);
      foreach (tally_latch[k]) tally_latch[k] = 0;
      note_table(at, layout);
    endfunction

    // The model knows nothing of the flips, so the scoreboard adds the
    // test's own CRC_MISMATCH to what it expects, for bytes taken at these cycles
    function void offset_crc_reads(longint low_take, longint high_take = -1);
      int value;
      if (WITH_DUT == 0) return;
      if (low_take >= 0) begin
        void'(tally_value(CRC_COUNTER, low_take, value));
        tb_log.read_offset[`MT_REG_CRC_MISMATCH_LO] = value & 8'hFF;
        tb_log.read_offset[`MT_REG_CRC_MISMATCH_HI] = value >> 8;
      end else if (high_take >= 0) begin
        tb_log.read_offset[`MT_REG_CRC_MISMATCH_HI] = (tally_latch[CRC_COUNTER] < 0) ? 0 : tally_latch[CRC_COUNTER];
      end
    endfunction

    function void check_count(int counter, int value, longint take, string what);
      int expected;
      if (WITH_DUT == 0) return;
      if (!tally_value(counter, take, expected)) begin
        tally_latch[counter] = -1;
        return;
      end
      tally_latch[counter] = expected >> 8;
      tally_checks++;
      if (value != expected)
        tb_log.error($sformatf("%s: %s reads %0d, the frames give %0d (low byte taken in cycle %0d)", what,
                               counter_names[counter], value, expected, take));
    endfunction

    function void check_latched(int counter, bit [7:0] value, string what);
      if (WITH_DUT == 0 || tally_latch[counter] < 0) return;
      tally_checks++;
      if (value != tally_latch[counter])
        tb_log.error($sformatf("%s: %s high byte alone reads %0d, latched at the last low byte read %0d", what,
                               counter_names[counter], value, tally_latch[counter]));
    endfunction

    // Cycle in which byte `index` of a read is taken
    function longint byte_take(mt_i2c_request request, int index);
      return request.first_read_cycle + TAKE_DELAY + index * BYTE_CYCLES;
    endfunction

    function longint first_take(longint start_at);
      return start_at + u_i2c.read_ack_delay() + TAKE_DELAY;
    endfunction

    // Every counter read starts at a cycle the test knows, so that it knows
    // the cycle each byte is taken in. Without one asked for, the START is
    // as early as the bus allows.
    function longint read_start(longint start_at);
      longint earliest;
      earliest = u_i2c.idle_since + `MT_I2C_MIN_PHASE;
      if (earliest < cycle + 4) earliest = cycle + 4;
      return (start_at >= 0) ? start_at : earliest;
    endfunction

    task counter_read(mt_i2c_request request, longint start_at);
      request.start_at = start_at;
      i2c(request);
      if (WITH_DUT != 0 && byte_take(request, 0) != first_take(start_at))
        $fatal(1, "counter read taken in cycle %0d, not %0d", byte_take(request, 0), first_take(start_at));
    endtask

    // Every counter in one read, each low byte before its high byte
    task read_frame_counters(string what, longint start_at = -1);
      mt_i2c_request request;
      start_at = read_start(start_at);
      offset_crc_reads(first_take(start_at) + 2 * CRC_COUNTER * BYTE_CYCLES);
      request = new(I2C_READ, `MT_REG_LINK_ERR_FRAMES_LO, 2 * FRAME_COUNTERS);
      counter_read(request, start_at);
      if (WITH_DUT == 0) return;
      for (int k = 0; k < FRAME_COUNTERS; k++)
        check_count(k, {request.data[2*k+1], request.data[2*k]}, byte_take(request, 2 * k), what);
    endtask

    // One counter's low and high byte in one read, and the cycle its low
    // byte is taken in; the value is 0 in pass A
    task read_counter_pair(int counter, string what, output int value, output longint take,
                           input longint start_at = -1);
      mt_i2c_request request;
      start_at = read_start(start_at);
      take = first_take(start_at);
      if (counter == CRC_COUNTER) offset_crc_reads(take);
      request = new(I2C_READ, counter_low(counter), 2);
      counter_read(request, start_at);
      value = (WITH_DUT != 0) ? {request.data[1], request.data[0]} : 0;
      if (WITH_DUT != 0) check_count(counter, value, take, what);
    endtask

    task read_counter_high(int counter, string what, longint start_at = -1);
      mt_i2c_request request;
      start_at = read_start(start_at);
      if (counter == CRC_COUNTER) offset_crc_reads(-1, first_take(start_at));
      request = new(I2C_READ, counter_low(counter) + 1, 1);
      counter_read(request, start_at);
      if (WITH_DUT != 0) check_latched(counter, request.data[0], what);
    endtask

    // Clear written so that it is presented at the given slot phase (any
    // when -1), with junk in the unused bits; returns the cycle it applies in
    task clear_frame_counters(bit [`MT_FRAME_COUNTERS-1:0] counters, output longint applied, input int phase = -1,
                              input bit [7:0] junk = 8'h00);
      longint presented;
      if (phase < 0) phase = rng.range(0, SLOT - 1);
      presented = next_at_phase(cycle + CLEAR_LEAD, phase);
      write_reg(`MT_REG_FRAME_COUNTER_CLEAR, 8'(counters) | (junk & 8'hE0), presented - TAKE_DELAY);
      applied = clear_applied(presented);
      tally_restart(applied, counters);
    endtask

    // Counting starts from a clear of all five, so that pass B knows every
    // frame since
    task start_tally();
      longint applied;
      load_tally_frames();
      foreach (tally_latch[k]) tally_latch[k] = -1;
      note_table(cycle, active);
      clear_frame_counters(ALL_COUNTERS, applied);
      wait_periods(2);
    endtask

    // Frame CRC
    function bit [`MT_CRC_W-1:0] frame_crc(bit [FRAME_BITS-1:0] frame, mt_tb_config layout);
      return mt_tb_pkg::frame_crc(frame, layout.out_links, layout.field_start[`MT_FIELD_CRC]);
    endfunction

    function bit crc_holds(bit [FRAME_BITS-1:0] frame, mt_tb_config layout);
      return frame[layout.field_start[`MT_FIELD_CRC]+:`MT_CRC_W] == frame_crc(frame, layout);
    endfunction

    // The CRC field on a free half word of the enabled links, on one more
    // link when none is free, and without the header and the module sum
    // when all links are full; 0 when the build has no room even then
    function bit place_crc(mt_tb_config next);
      int  free [$];
      bit  taken;
      int  last;
      int  spare [2] = '{`MT_FIELD_HEADER, `MT_FIELD_SUM};
      int  dropped;
      next.field_enable[`MT_FIELD_CRC] = 1'b0;
      dropped = 0;
      forever begin
        free.delete();
        for (int start = 0; start + `MT_CRC_W <= 32 * next.out_links; start += `MT_CRC_ALIGN) begin
          taken = 1'b0;
          for (int k = 0; k < `MT_FIELDS; k++) begin
            if (k == `MT_FIELD_CRC || !next.field_enable[k]) continue;
            last = next.field_start[k] + next.field_width(k);
            if (next.field_start[k] < start + `MT_CRC_W && last > start) taken = 1'b1;
          end
          if (!taken) free.push_back(start);
        end
        if (free.size() > 0) break;
        if (next.out_links < MAX_LINKS) begin
          next.out_links++;
        end else begin
          if (dropped == $size(spare)) return 1'b0;
          next.field_enable[spare[dropped]] = 1'b0;
          dropped++;
        end
      end
      next.field_start[`MT_FIELD_CRC] = free[rng.range(0, free.size() - 1)];
      next.field_enable[`MT_FIELD_CRC] = 1'b1;
      return 1'b1;
    endfunction

    // Commit of a table under traffic outside the threshold-sum mode, noted
    // for the tally from its target frame on
    task commit_counted(mt_tb_config next, string what, int ahead = 400);
      longint target_period;
      longint at;
      write_settings(next);
      shadow.copy_from(next);
      commit(ahead, target_period);
      at = u_source.phase0_of(target_period) + L;
      note_table(at, next);
      if (mode_watched) plan_mode(at, next);
      wait_cycle(at + SLOT);
      activate(at, shadow);
      expect_committed(what);
    endtask

    function int enabled_link();
      int links [$];
      for (int j = 0; j < `MT_IN_LINKS; j++) if (active.link_enable[j]) links.push_back(j);
      return links[rng.range(0, links.size() - 1)];
    endfunction

    // Output link reset on a period, with its training frames left out of the tally
    function void plan_counted_training(longint period, int count);
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      for (int i = 0; i < count; i++) tally_training[u_source.phase0_of(period + i) + L] = 1'b1;
    endfunction

    // Doubled strobes: each flags its crossing with a strobe error
    function void plan_doubled(longint first, int count);
      for (int i = 0; i < count; i++) begin
        u_source.slot_plan[first+i] = SLOT_DOUBLED;
        u_source.extra_phase_plan[first+i] = rng.range(1, SLOT - 1);
      end
    endfunction

    // Output register flips
    //
    // A flip of the frame at cycle S inverts the bits of mask in the output
    // register from just after the edge that starts cycle S + delay. With no
    // delay the scoreboard takes the model's values in those bits, and the
    // test checks them itself.
    int     flips_judged = 0;
    int     flips_failing = 0;
    bit     flip_judge_on = 1'b0;
    longint flip_frame_of [longint];

    function bit [FRAME_BITS-1:0] draw_flip(int low, int high);
      bit [FRAME_BITS-1:0] mask;
      int                  bits;
      mask = '0;
      bits = rng.range(1, 3);
      while ($countones(mask) < bits && $countones(mask) < high - low) mask[rng.range(low, high - 1)] = 1'b1;
      return mask;
    endfunction

    function void plan_flip(longint at, bit [FRAME_BITS-1:0] mask, int delay = 0);
      tally_flips[at] = mask;
      tally_flip_delay[at] = delay;
      if (WITH_DUT == 0) return;
      if (!tally_frames.exists(at)) $fatal(1, "a flip planned at cycle %0d, which has no expected frame", at);
      output_flip_plan[at+delay] = mask;
      flip_frame_of[at+delay] = at;
      if (flip_spoils(at)) crc_spoiled[at] = 1'b1;
      if (delay == 0) begin
        scoreboard_mask[at] = mask;
        scoreboard_fill[at] = tally_frames[at] & mask;
      end
      // The packer's checker holds assertions on the output register
      checks_off_plan[at-2] = 2'b10;
    endfunction

    function void judge_flip(longint at, bit [FRAME_BITS-1:0] frame);
      bit [FRAME_BITS-1:0] expected;
      mt_tb_config         layout;
      expected = tally_frames[at];
      layout = table_at(at);
      flips_judged++;
      if (frame !== (expected ^ tally_flips[at]))
        tb_log.error($sformatf("flipped frame at cycle %0d differs from the model's in more than the flipped bits",
                               at));
      if (!flip_spoils(at)) return;
      if (!crc_holds(expected, layout))
        tb_log.error($sformatf("the model's frame at cycle %0d fails its own CRC", at));
      if (crc_holds(frame, layout)) begin
        tb_log.error($sformatf("flipped frame at cycle %0d still passes its CRC", at));
      end else begin
        flips_failing++;
        $display("flip in cycle S + %0d of the frame at cycle %0d: CRC field %04h, %04h computed, a bad CRC as planned",
                 tally_flip_delay[at], at, frame[layout.field_start[`MT_FIELD_CRC]+:`MT_CRC_W],
                 frame_crc(frame, layout));
      end
    endfunction

    // Each flipped frame as the link carries it in the cycle of its flip
    task watch_flips();
      bit [FRAME_BITS-1:0] frame;
      forever begin
        @(negedge clk);
        if (!flip_frame_of.exists(cycle)) continue;
        frame = '0;
        frame[MAX_LINKS*32-1:0] = m_link_data;
        judge_flip(flip_frame_of[cycle], frame);
      end
    endtask

    task start_flip_judge();
      if (WITH_DUT == 0 || flip_judge_on) return;
      flip_judge_on = 1'b1;
      fork
        watch_flips();
      join_none
    endtask

    // Flips of `count` data frames from the next few periods on, one or two
    // periods apart, the bits drawn from low to high; returns the last period
    function longint plan_flips(int count, int low, int high, longint first = -1, int delay = 0);
      longint period;
      period = (first >= 0) ? first : u_source.period_next() + 4;
      for (int i = 0; i < count; i++) begin
        plan_flip(u_source.phase0_of(period) + L, draw_flip(low, high), delay);
        if (i < count - 1) period += rng.range(1, 2);
      end
      return period;
    endfunction

    function void report_flips(int planned);
      if (WITH_DUT == 0) return;
      $display("%0d output register flips made, %0d frames judged, %0d of them leave with a bad CRC", output_flips_done,
               flips_judged, flips_failing);
      if (output_flips_done != planned || flips_judged != planned)
        tb_log.error($sformatf("%0d flips planned, %0d made and %0d judged", planned, output_flips_done, flips_judged));
    endfunction

    function void report_tally(int least);
      if (WITH_DUT == 0) return;
      $display("%0d counter values checked against the model's frames", tally_checks);
      if (tally_checks < least)
        tb_log.error($sformatf("only %0d counter values checked against the frames, at least %0d planned",
                               tally_checks, least));
    endfunction

    // Bring-up in the threshold-sum mode with P at most cap_most, and the
    // CRC field where asked for
    task bring_up_small_p(bit [`MT_FIELDS-1:0] keep, int cap_most, bit crc);
      mt_tb_config next;
      start_threshold_watch();
      power_up();
      read_regs(`MT_REG_ID, 5);
      next = new();
      next.draw_datapath(rng);
      next.draw_link_settings(rng);
      next.draw_frame_words(rng);
      draw_threshold_table(next, keep | (crc ? FIELD_CRC : '0));
      if (next.payload_cap > cap_most) next.payload_cap = rng.range(`MT_REC_EMPTY_W, cap_most);
      if (!crc) next.field_enable[`MT_FIELD_CRC] = 1'b0;
      next.tag_offset = u_source.fe_delay;
      write_settings(next);
      write_block(next, `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1, !lean_bring_up);
      if (lean_bring_up) next.clear_encoder();
      write_thresholds(next);
      read_back(3);
      commit_planned(next, 1'b0, 1'b1, 1'b1, 400, 1'b0, 0.9);
      note_table(switch_at, next);
    endtask

    // The four flag counters
    //
    // Links lost, zero sums, strobe errors and training frames in the encoder
    // mode, then the same without the error flags field, which the counters
    // do not need
    task test_frame_counts();
      mt_tb_config next;
      int          dead;
      int          train;
      longint      first;
      longint      reset_period;
      int          earlier;
      int          later;
      longint      earlier_take;
      longint      later_take;
      bring_up(FIELD_TAG | FIELD_FLAGS);
      start_tally();
      wait_periods(20);
      dead = enabled_link();

      // link lost to zero words, then to random words
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(rng.range(30, 60));
      u_source.link_state[dead] = LINK_ALIVE;
      wait_periods(active.lock_n + 8);
      read_frame_counters("after a link sent zero words");
      u_source.link_state[dead] = LINK_DEAD_RANDOM;
      wait_periods(rng.range(30, 60));
      u_source.link_state[dead] = LINK_ALIVE;
      wait_periods(active.lock_n + 8);

      // zero cells, then strobe errors of each kind
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(rng.range(20, 40));
      u_source.cells.kind = CELLS_SHOWER;
      first = u_source.period_next() + 3;
      u_source.slot_plan[first] = SLOT_MISSING;
      u_source.slot_plan[first+8] = SLOT_OFF_PHASE;
      u_source.extra_phase_plan[first+8] = rng.range(1, SLOT - 1);
      plan_doubled(first + 16, rng.range(5, 15));
      wait_periods(50);
      read_frame_counters("after zero sums and strobe errors");

      // training frames carry no counted flag, even with a link lost and zero cells
      train = active.train_count;
      reset_period = u_source.period_next() + 6;
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      plan_counted_training(reset_period, train);
      plan_doubled(reset_period - 2, train + 4);
      wait_cycle(u_source.phase0_of(reset_period) - 3 * SLOT);
      u_source.cells.kind = CELLS_ZERO;
      wait_cycle(u_source.phase0_of(reset_period + train + 3));
      u_source.link_state[dead] = LINK_ALIVE;
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(active.lock_n + 8);
      read_frame_counters("after training frames");

      // without the flags field, a lost link still counts every frame
      next = new();
      next.copy_from(shadow);
      next.field_enable[`MT_FIELD_FLAGS] = 1'b0;
      commit_counted(next, "table without the flags field");
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(10);
      read_counter_pair(`MT_FRAME_CLEAR_LINK_ERR, "link lost, flags field off", earlier, earlier_take);
      wait_periods(rng.range(20, 40));
      read_counter_pair(`MT_FRAME_CLEAR_LINK_ERR, "link lost, flags field off", later, later_take);
      if (WITH_DUT != 0 && later - earlier != count_cycles(earlier_take - 1, later_take))
        tb_log.error($sformatf("LINK_ERR_FRAMES went from %0d to %0d without the flags field, %0d frames left between",
                               earlier, later, count_cycles(earlier_take - 1, later_take)));
      u_source.link_state[dead] = LINK_ALIVE;
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(rng.range(20, 40));
      u_source.cells.kind = CELLS_SHOWER;
      plan_doubled(u_source.period_next() + 3, rng.range(3, 8));
      wait_periods(20);
      read_frame_counters("flags field off");

      // the field back, and counting checked from a new clear
      next.copy_from(shadow);
      next.field_enable[`MT_FIELD_FLAGS] = 1'b1;
      commit_counted(next, "table with the flags field again");
      start_tally();
      u_source.link_state[dead] = LINK_DEAD_RANDOM;
      u_source.cells.kind = CELLS_RANDOM;
      wait_periods(40);
      u_source.link_state[dead] = LINK_ALIVE;
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(active.lock_n + 8);
      read_frame_counters("at the end");
      report_tally(4 * 5);
    endtask

    // Truncation in the threshold-sum mode: records cut for room with a
    // small P, the flag owed by training frames and by a mode exit
    task test_frame_counts_trunc();
      mt_tb_config next;
      int          dead;
      longint      period;
      bring_up_small_p(FIELD_TAG, 100, 1'b0);
      start_tally();
      dead = enabled_link();
      set_load(1.4);
      wait_periods(120);
      read_frame_counters("records cut for room");

      // a link lost while records are cut
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(rng.range(20, 40));
      u_source.link_state[dead] = LINK_ALIVE;
      set_load(0.5);
      wait_periods(80);
      read_frame_counters("link lost in threshold-sum");

      // training with records queued: the first data frame owes the flag
      set_load(1.05);
      wait_periods(60);
      period = u_source.period_next() + 3;
      plan_training(period, active.train_count);
      plan_counted_training(period, active.train_count);
      wait_periods(active.train_count + 40);
      read_frame_counters("after training in threshold-sum");

      // leaving the mode with records queued flags the first frame of the new one
      set_load(1.05);
      wait_periods(60);
      next = new();
      next.copy_from(shadow);
      draw_mode(next, `MT_MODE_ENCODER, FIELD_MODE | FIELD_FLAGS);
      write_settings(next);
      commit_planned(next, 1'b1, 1'b0, 1'b1, 400, 1'b1);
      note_table(switch_at, next);
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(40);

      // training outside the mode discards nothing
      period = u_source.period_next() + 3;
      plan_counted_training(period, active.train_count);
      wait_periods(active.train_count + 30);
      read_frame_counters("after a mode exit and training");

      // entering the mode again finds the queue empty
      next.copy_from(shadow);
      draw_threshold_table(next, FIELD_TAG);
      write_settings(next);
      commit_planned(next, 1'b0, 1'b1, 1'b1, 400, 1'b0, 1.3);
      note_table(switch_at, next);
      wait_periods(100);
      read_frame_counters("at the end");
      report_stream("frame_counts_trunc");
      check_planned();
      report_tally(5 * 5);
    endtask

    // Whole 16-bit values
    //
    // Every frame counts in four counters at once (a lost link, zero cells,
    // doubled strobes and a flip in every frame), then in TRUNC_FRAMES
    // (threshold-sum, records of every cell and a small P). Each pair read
    // is timed so that the counter passes a multiple of 256 between its low
    // and its high byte.
    task read_across_carry(int counter, longint applied, string what);
      int     target;
      int     value;
      longint take;
      longint low_take;
      longint start_at;
      target = 256 - rng.range(1, 18);
      take = cycle + u_i2c.read_ack_delay() + 3 * SLOT;
      while (count_cycles(applied, take) % 256 != target) take += SLOT;
      take = next_at_phase(take, rng.range(0, SLOT - 1));
      while (count_cycles(applied, take) % 256 != target) take--;
      start_at = take - u_i2c.read_ack_delay() - TAKE_DELAY;
      read_counter_pair(counter, what, value, low_take, start_at);
      if (WITH_DUT != 0 && value != count_cycles(applied, take))
        tb_log.error($sformatf("%s: %s reads %0d, %0d frames were counted by its low byte and %0d by its high byte",
                               what, counter_names[counter], value, count_cycles(applied, take),
                               count_cycles(applied, take + BYTE_CYCLES)));
    endtask

    task test_frame_counter_whole();
      mt_tb_config next;
      int          dead;
      longint      first;
      longint      last;
      longint      applied;
      int          order [$];
      int          planned;
      bring_up(FIELD_TAG | FIELD_FLAGS | FIELD_CRC);
      next = new();
      load_tally_frames();
      foreach (tally_latch[k]) tally_latch[k] = 0;
      note_table(cycle, active);
      start_flip_judge();

      // four counters count every frame
      dead = enabled_link();
      first = u_source.period_next() + 4;
      last = first + 3600;
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      u_source.cells.kind = CELLS_ZERO;
      plan_doubled(first - 2, last - first + 6);
      for (longint p = first; p <= last; p++)
        plan_flip(u_source.phase0_of(p) + L, draw_flip(0, 32 * active.out_links));
      planned = last - first + 1;
      wait_cycle(u_source.phase0_of(first) + 290 * SLOT);

      // no low byte read since reset: every high byte alone reads 0
      for (int k = 0; k < FRAME_COUNTERS; k++) read_counter_high(k, "before any low byte read");
      clear_frame_counters(ALL_COUNTERS, applied);
      for (int k = 0; k < FRAME_COUNTERS; k++)
        if (k != `MT_FRAME_CLEAR_TRUNC) order.insert(rng.range(0, order.size()), k);
      foreach (order[i]) read_across_carry(order[i], applied, "pair across a carry");

      // the high byte alone keeps the value latched with the low byte, through a clear
      read_counter_high(order[0], "high byte alone while counting");
      clear_frame_counters(8'h01 << order[1], applied);
      wait_periods(2);
      read_counter_high(order[1], "high byte alone after a clear");
      read_frame_counters("four counters counting");
      if (cycle > u_source.phase0_of(last) + L)
        $fatal(1, "the reads ran past the frames that count, which end at cycle %0d", u_source.phase0_of(last) + L);
      wait_cycle(u_source.phase0_of(last) + L + SLOT);
      u_source.link_state[dead] = LINK_ALIVE;

      // TRUNC_FRAMES: records of all 48 cells against a small P
      next.copy_from(shadow);
      draw_threshold_table(next, FIELD_TAG | FIELD_CRC);
      next.payload_cap = rng.range(`MT_REC_EMPTY_W, `MT_REC_EMPTY_W + 20);
      write_settings(next);
      start_threshold_watch();
      commit_planned(next, 1'b0, 1'b1, 1'b1);
      note_table(switch_at, next);
      u_source.cells.kind = CELLS_MAX;
      wait_periods(30);
      clear_frame_counters(8'h01 << `MT_FRAME_CLEAR_TRUNC, applied);
      read_across_carry(`MT_FRAME_CLEAR_TRUNC, applied, "pair across a carry");
      read_counter_high(`MT_FRAME_CLEAR_TRUNC, "high byte alone while counting");
      read_frame_counters("at the end");
      report_flips(planned);
      report_tally(5 + 5 + 3);
    endtask

    // Clears
    //
    // Each clear bit alone while the counted events have stopped, then
    // clears that meet a frame's count: held at phase 10 to 2 until phase 3,
    // the cycle in which the frame is counted, and applied at phase 3 to 9.
    task test_frame_counter_clears();
      mt_tb_config next;
      int          dead;
      int          order [$];
      longint      applied;
      longint      target_period;
      longint      window;
      int          planned;
      int          phases [$];
      bring_up_small_p(FIELD_TAG, 120, 1'b1);
      start_tally();
      start_flip_judge();
      dead = enabled_link();

      // every counter counts
      set_load(1.4);
      wait_periods(60);
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(rng.range(10, 30));
      u_source.link_state[dead] = LINK_ALIVE;
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(rng.range(10, 30));
      set_load(0.3);
      plan_doubled(u_source.period_next() + 3, rng.range(3, 12));
      planned = rng.range(4, 12);
      void'(plan_flips(planned, 0, 32 * active.out_links));
      wait_periods(80);
      read_frame_counters("before the clears");

      // each bit alone, and the unused bits alone
      for (int k = 0; k < FRAME_COUNTERS; k++) order.insert(rng.range(0, order.size()), k);
      foreach (order[i]) begin
        clear_frame_counters(8'h01 << order[i], applied, -1, rng.chance(50) ? 8'(rng.next()) : 8'h00);
        wait_periods(2);
        read_frame_counters($sformatf("after a clear of %s alone", counter_names[order[i]]));
      end
      clear_frame_counters('0, applied, -1, 8'hE0);
      wait_periods(2);
      read_frame_counters("after a write of the unused bits");

      // clears that meet a count, at phases 10 to 2, at 3 itself and at 4 to 9
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(10);
      foreach (MEETING_PHASES[i]) phases.insert(rng.range(0, phases.size()), MEETING_PHASES[i]);
      foreach (phases[i]) begin
        clear_frame_counters((8'h01 << `MT_FRAME_CLEAR_LINK_ERR) | (rng.chance(50) ? 8'h01 << `MT_FRAME_CLEAR_ZERO_SUM :
                             8'h00), applied, phases[i]);
        $display("clear presented at phase %0d, applied in cycle %0d at phase %0d", phases[i], applied,
                 slot_phase(applied));
        wait_periods(rng.range(1, 4));
        read_frame_counters($sformatf("after a clear presented at phase %0d", phases[i]));
      end

      // a clear held by a commit window lands after it
      next = new();
      next.copy_from(shadow);
      next.header = rng.next();
      write_reg(`MT_REG_HEADER, next.header);
      shadow.copy_from(next);
      commit(500, target_period);
      window = u_source.phase0_of(target_period);
      write_reg(`MT_REG_FRAME_COUNTER_CLEAR, ALL_COUNTERS, window + rng.range(8, 45) - TAKE_DELAY);
      applied = window + `MT_TP_PACK;
      tally_restart(applied, ALL_COUNTERS);
      wait_cycle(window + L + SLOT);
      note_table(window + L, next);
      activate(window + L, shadow);
      expect_committed("header commit");
      read_frame_counters("after a clear in a commit window");
      u_source.link_state[dead] = LINK_ALIVE;
      set_load(0.5);
      wait_periods(20);
      read_frame_counters("at the end");
      report_stream("frame_counter_clears");
      check_planned();
      report_flips(planned);
      report_tally(5 * 18);
    endtask

    // A reset in the middle of counting. No strobe comes from just before the
    // reset until the reads are done, so no frame is counted after it.
    task test_frame_counter_reset();
      int     dead;
      longint period;
      longint release_at;
      bring_up(FIELD_TAG | FIELD_FLAGS);
      start_tally();
      dead = enabled_link();
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(280);
      u_source.cells.kind = CELLS_ZERO;
      wait_periods(rng.range(5, 20));
      read_frame_counters("before the reset");

      period = u_source.period_next() + 20;
      release_at = u_source.phase0_of(period) + rng.range(0, SLOT - 1);
      for (longint p = period - 4; p < period + 480; p++) u_source.slot_plan[p] = SLOT_MISSING;
      u_source.fcmd_plan[period+481] = `MT_FCMD_CROSSING_RESET;
      reset_block(release_at - rng.range(3, 40), release_at);
      shadow.set_reset();
      active.set_reset();
      tally_reset(release_at);
      read_counter_high(`MT_FRAME_CLEAR_LINK_ERR, "high byte in the first cycle after reset", release_at + 2);
      read_frame_counters("after reset");

      // strobes again: the links lock and the lost one keeps the flag up
      wait_cycle(u_source.phase0_of(period + 480) + 30 * SLOT);
      read_frame_counters("links locked again");
      u_source.link_state[dead] = LINK_ALIVE;
      u_source.cells.kind = CELLS_SHOWER;
      wait_periods(20);
      read_frame_counters("at the end");
      report_tally(5 * 3);
    endtask

    // Output self-check
    //
    // Flips of one to three bits of the output register in cycle S of data
    // frames with the CRC field on, each counted once. Flips in training
    // frames, with the field off and in links from OUT_LINKS up count nothing.
    task test_crc_self_check();
      mt_tb_config next;
      longint      period;
      longint      applied;
      int          train;
      int          start;
      bring_up(FIELD_TAG | FIELD_FLAGS | FIELD_CRC);
      next = new();
      start_tally();
      start_flip_judge();
      u_source.cells.kind = CELLS_RANDOM;

      // anywhere in the enabled links, then in the CRC field, the flags field
      // and two frames in a row
      period = plan_flips(rng.range(8, 14), 0, 32 * active.out_links);
      start = active.field_start[`MT_FIELD_CRC];
      period = plan_flips(2, start, start + `MT_CRC_W, period + 2);
      start = active.field_start[`MT_FIELD_FLAGS];
      period = plan_flips(1, start, start + `MT_FLAGS_W, period + 2);
      plan_flip(u_source.phase0_of(period + 2) + L, draw_flip(0, 32 * active.out_links));
      plan_flip(u_source.phase0_of(period + 3) + L, draw_flip(0, 32 * active.out_links));
      wait_cycle(u_source.phase0_of(period + 3) + L + SLOT);
      read_frame_counters("flips in data frames");

      // flips after cycle S: the self-check reads the register in S + 2. The
      // force holds over the edge after its cycle, so no flip is made in the
      // frame's last cycle, whose edge loads the next frame.
      period = u_source.period_next() + 4;
      for (int delay = 1; delay < SLOT - 1; delay++) begin
        plan_flip(u_source.phase0_of(period) + L, draw_flip(0, 32 * active.out_links), delay);
        period += rng.range(1, 2);
      end
      wait_cycle(u_source.phase0_of(period) + L + SLOT);
      read_frame_counters("flips after the frame's first cycle");

      // links from OUT_LINKS up are outside the CRC
      if (active.out_links < MAX_LINKS) begin
        period = plan_flips(4, 32 * active.out_links, 32 * MAX_LINKS);
        wait_cycle(u_source.phase0_of(period) + L + SLOT);
        read_frame_counters("flips above OUT_LINKS");
      end

      // training frames, and the first data frame after them
      train = active.train_count;
      period = u_source.period_next() + 4;
      plan_counted_training(period, train);
      for (int i = 0; i <= train; i++) plan_flip(u_source.phase0_of(period + i) + L, draw_flip(0, 32 * active.out_links));
      wait_cycle(u_source.phase0_of(period + train) + L + SLOT);
      read_frame_counters("flips in training frames");

      // the field off
      next.copy_from(shadow);
      next.field_enable[`MT_FIELD_CRC] = 1'b0;
      commit_counted(next, "table without the CRC field");
      period = plan_flips(rng.range(4, 8), 0, 32 * active.out_links);
      wait_cycle(u_source.phase0_of(period) + L + SLOT);
      read_frame_counters("flips with the field off");

      // the field on again at another place, and a clear of the count
      next.copy_from(shadow);
      if (!place_crc(next)) $fatal(1, "no room for the CRC field in %0d links", MAX_LINKS);
      commit_counted(next, "table with the CRC field again");
      period = plan_flips(rng.range(3, 6), 0, 32 * active.out_links);
      wait_cycle(u_source.phase0_of(period) + L + SLOT);
      read_frame_counters("flips with the field on again");
      clear_frame_counters(8'h01 << CRC_COUNTER, applied);
      wait_periods(2);
      read_frame_counters("after a clear of CRC_MISMATCH");
      report_flips(tally_flips.size());
      report_tally(5 * 6);
    endtask

    task run_counters_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "frame_counts":         test_frame_counts();
        "frame_counts_trunc":   test_frame_counts_trunc();
        "frame_counter_whole":  test_frame_counter_whole();
        "frame_counter_clears": test_frame_counter_clears();
        "frame_counter_reset":  test_frame_counter_reset();
        "crc_self_check":       test_crc_self_check();
        default:                found = 1'b0;
      endcase
    endtask
