// Pattern generator and snapshot buffer tests, included inside mt_conc_tests

    bit [11:0] pattern_source_now = '0;
    int        pattern_length_now = `MT_PATTERN_LENGTH_MAX;
    int        pattern_slip_now = 0;
    int        pattern_header_now = 1;
    int        pattern_commits = 0;
    int        snapshot_runs = 0;

    function int pattern_address(int entry, int word);
      return `MT_PATTERN_WINDOW_BASE + `MT_PATTERN_BYTES_PER_ENTRY * entry + 4 * word;
    endfunction

    function int snapshot_address(int entry, int byte_index);
      return `MT_SNAPSHOT_WINDOW_BASE + `MT_SNAPSHOT_BYTES_PER_ENTRY * entry + byte_index;
    endfunction

    // A stored word: random bits, with the marker and the tag of crossings
    // that replay entry e at length 16 when headed
    function bit [31:0] pattern_word(int entry, bit headed);
      bit [31:0] word;
      word = rng.next();
      if (headed) word[31:28] = {1'b1, 3'((entry + 8 * 16 - active.tag_offset) % 8)};
      return word;
    endfunction

    // Entries first to last, from the lowest to the highest link of `links`,
    // one write per entry
    task pattern_load(int first, int last, bit [11:0] links, int headed_percent = 80);
      bit [7:0] data [$];
      bit [31:0] word;
      int low;
      int high;
      low = 0;
      while (!links[low]) low++;
      high = 11;
      while (!links[high]) high--;
      for (int entry = first; entry <= last; entry++) begin
        data.delete();
        for (int j = low; j <= high; j++) begin
          word = pattern_word(entry, rng.chance(headed_percent));
          for (int b = 0; b < 4; b++) data.push_back(word[8*b+:8]);
        end
        write_bytes(pattern_address(entry, low), data);
      end
    endtask

    task pattern_read_back(int first, int last, bit [11:0] links);
      int low;
      int high;
      low = 0;
      while (!links[low]) low++;
      high = 11;
      while (!links[high]) high--;
      for (int entry = first; entry <= last; entry++)
        read_regs(pattern_address(entry, low), 4 * (high - low + 1));
    endtask

    // A commit of the pattern group, with LOCK_N and LINK_ENABLE when given.
    // The scoreboard checks every frame, so the test only keeps its own copy.
    task pattern_commit(bit [11:0] source, int length, int slip, int header, int lock_n = -1, int enable = -1,
                        int ahead = 400);
      bit [7:0] data [$];
      data = '{8'(source), 8'(source >> 8), 8'(length), 8'(slip), 8'(header)};
      write_bytes(`MT_REG_PATTERN_SOURCE_LO, data);
      if (lock_n >= 0) begin
        write_reg(`MT_REG_LOCK_N, 8'(lock_n));
        shadow.lock_n = lock_n;
      end
      if (enable >= 0) begin
        data = '{8'(enable), 8'(enable >> 8)};
        write_bytes(`MT_REG_LINK_ENABLE_LO, data);
        shadow.link_enable = 12'(enable);
      end
      commit_and_wait(1'b1, ahead);
      pattern_source_now = source;
      pattern_length_now = length;
      pattern_slip_now = slip;
      pattern_header_now = header;
      pattern_commits++;
      $display("pattern commit %0d: source %03h, length code %0d, slip %0d, header %0d", pattern_commits, source,
               length, slip, header);
    endtask

    // Links switched to the generator while it does not own the memory get
    // words staged without it first, whose bits the specification leaves
    // open. They are switched disabled, at LOCK_N 5, and enabled after.
    task pattern_switch_on(bit [11:0] source, int length, int slip, int header);
      bit [11:0] enable;
      enable = active.link_enable;
      pattern_commit(source, length, slip, header, 5, enable & ~source);
      pattern_commit(source, length, slip, header, -1, enable);
    endtask

    // GEN_ERROR_COUNT counts in cycle 4 of a token, so its byte is taken at
    // slot phase 10, away from any count
    task pattern_read_status();
      longint start;
      int     ahead;
      ahead = 1;
      do begin
        start = u_source.phase0_of(u_source.period_next() + ahead) + 10 - 6 - u_i2c.read_ack_delay();
        ahead++;
      end while (start < cycle + 4 || start < u_i2c.idle_since + `MT_I2C_MIN_PHASE);
      read_regs(`MT_REG_GEN_ERROR_COUNT, 1, start);
      read_regs(`MT_REG_PATTERN_STATUS, 1);
    endtask

    // A bit of the pattern memory inverted in a phase 0 cycle, which no
    // slot's read of an entry can straddle
    function void plan_pattern_flip(longint period, int row, int bit_index);
      pattern_flip_plan[u_source.phase0_of(period)] = {8'(row), 8'(bit_index)};
    endfunction

    function bit [11:0] pattern_links(int least, int most);
      bit [11:0] links;
      int count;
      count = rng.range(least, most);
      links = '0;
      while ($countones(links) < count) links[rng.range(0, 11)] = 1'b1;
      return links;
    endfunction

    // Snapshot

    task snapshot_arm(bit source, bit [6:0] kinds, int post, int crossing, bit [7:0] control = 8'h01,
                      longint last_rise_at = -1);
      bit [7:0] data [$];
      data = '{8'(source), 8'(kinds), 8'(post), 8'(crossing), 8'(crossing >> 8)};
      write_bytes(`MT_REG_SNAPSHOT_SOURCE, data);
      write_reg(`MT_REG_SNAPSHOT_CTRL, control, last_rise_at);
      snapshot_runs++;
    endtask

    task snapshot_status();
      read_regs(`MT_REG_SNAPSHOT_STATUS, 6);
    endtask

    // Entries from `first`, `count` of them, each from byte 0 or only its
    // crossing and flag bytes
    task snapshot_entries(int first, int count, bit whole, int words = `MT_IN_LINKS);
      for (int e = 0; e < count; e++) begin
        if (whole) read_regs(snapshot_address((first + e) % 16, 0), 4 * words);
        read_regs(snapshot_address((first + e) % 16, 56), 7);
      end
    endtask

    // Crossing of the token `ahead` periods after the next one. The arm
    // that follows takes about 150 periods of I2C, so triggers by crossing
    // number are planned further ahead than that.
    function int crossing_ahead(int ahead);
      return (u_source.crossing_next() + ahead) % CROSSINGS;
    endfunction

    task wait_crossing(int crossing, int extra);
      wait_cycle(u_source.phase0_of(u_source.period_of_crossing(crossing)) + SLOT * extra);
    endtask

    // Tests

    // Every PATTERN_LENGTH code, slips 0, 1, 8 and 31, header replaced and as stored
    task test_pattern_lengths();
      bit [11:0] links;
      int codes [$];
      int slips [4] = '{0, 1, 8, 31};
      bring_up();
      links = pattern_links(2, 3);
      pattern_load(0, 15, links);
      pattern_read_back(0, 1, links);
      pattern_switch_on(links, 4, 0, 1);
      mixed_cells(60);
      for (int c = 0; c <= `MT_PATTERN_LENGTH_MAX; c++) codes.insert(rng.range(0, codes.size()), c);
      foreach (codes[i]) begin
        pattern_commit(links, codes[i], slips[i % 4], 1);
        mixed_cells(40);
        pattern_read_status();
        pattern_commit(links, codes[i], slips[(i + 1) % 4], 0);
        mixed_cells(40);
      end
      // header replaced again, so that the lock flags settle before the last reads
      pattern_commit(links, pattern_length_now, pattern_slip_now, 1);
      mixed_cells(60);
      pattern_read_status();
    endtask

    // Links on the generator beside links on the deserializer, one of which
    // is lost and found again
    task test_pattern_mix();
      bit [11:0] links;
      int dead;
      bring_up();
      links = pattern_links(4, 8);
      pattern_load(0, 15, 12'hFFF);
      pattern_switch_on(links, rng.range(2, 4), rng.range(0, 31), 1);
      mixed_cells(300);
      do dead = rng.range(0, 11); while (links[dead]);
      u_source.link_state[dead] = LINK_DEAD_ZERO;
      wait_periods(100);
      u_source.link_state[dead] = LINK_ALIVE;
      mixed_cells(300);
      pattern_read_status();
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
    endtask

    // Sources and slips switched by commits under traffic, and a length
    // change that needs no relock
    task test_pattern_switch();
      bit [11:0] links;
      bring_up();
      pattern_load(0, 15, 12'hFFF);
      links = pattern_links(3, 5);
      pattern_switch_on(links, 3, 4, 1);
      mixed_cells(100);
      repeat (3) begin
        links = links ^ pattern_links(1, 3);
        if (links == 0) links[rng.range(0, 11)] = 1'b1;
        pattern_commit(links, pattern_length_now, pattern_slip_now, 1);
        mixed_cells(60);
        pattern_commit(links, pattern_length_now, rng.range(0, 31), 1);
        mixed_cells(60);
      end
      pattern_commit(links, (pattern_length_now + rng.range(1, 4)) % 5, pattern_slip_now, 1);
      mixed_cells(60);
      pattern_commit(links, pattern_length_now, pattern_slip_now, 0);
      mixed_cells(60);
      pattern_read_status();
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
    endtask

    // Crossing resets on the wrap and off it, and a missing strobe
    task test_pattern_crossing_reset();
      bit [11:0] links;
      u_source.bc0_at_wrap = 1'b1;
      bring_up();
      links = pattern_links(2, 4);
      pattern_load(0, 15, links);
      pattern_switch_on(links, 4, rng.chance(50) ? 0 : rng.range(1, 31), 1);
      repeat (2) begin
        u_source.fcmd_plan[u_source.period_next() + 2 + rng.range(0, 10)] = `MT_FCMD_CROSSING_RESET;
        wait_periods(60);
        pattern_read_status();
      end
      u_source.slot_plan[u_source.period_next() + 3] = SLOT_MISSING;
      wait_periods(60);
      pattern_read_status();
      // on the wrap, twice
      while (u_source.crossing_next() < CROSSINGS - 40 && u_source.crossing_next() > 40) wait_periods(200);
      wait_periods(CROSSINGS + 80);
      pattern_read_status();
    endtask

    // A flipped bit of a stored word and of a parity bit, found on every
    // replay, and the word written again
    task test_pattern_parity();
      bit [11:0] links;
      int link;
      int entry;
      bring_up();
      links = pattern_links(1, 3);
      link = 0;
      while (!links[link]) link++;
      pattern_load(0, 15, links);
      pattern_switch_on(links, 3, rng.range(0, 31), 1);
      entry = rng.range(0, 7);
      plan_pattern_flip(u_source.period_next() + 5, 8 * entry + link / 2, 32 * (link % 2) + rng.range(0, 31));
      wait_periods(100);
      pattern_read_status();
      plan_pattern_flip(u_source.period_next() + 5, 8 * ((entry + 3) % 8) + `MT_PATTERN_PARITY_ROW, link);
      wait_periods(100);
      pattern_read_status();
      // sources off, both words written again and read back, sources on
      pattern_commit('0, 3, pattern_slip_now, 1);
      pattern_load(entry, entry, links);
      pattern_load((entry + 3) % 8, (entry + 3) % 8, links);
      pattern_read_back(entry, entry, links);
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h40);
      pattern_switch_on(links, 3, pattern_slip_now, 1);
      wait_periods(100);
      pattern_read_status();
    endtask

    // Offsets 48 to 63 of an entry, each access followed by PATTERN_STATUS
    // and a mapped byte, which is refused while the generator owns the memory
    task pattern_unmapped(bit [11:0] links);
      bit [7:0] data [$];
      int entry;
      int unmapped;
      int mapped;
      int low;
      low = 0;
      while (!links[low]) low++;

      entry = rng.range(0, `MT_PATTERN_DEPTH - 1);
      unmapped = pattern_address(entry, `MT_IN_LINKS);
      mapped = pattern_address(entry, low) + rng.range(0, 3);
      write_reg(unmapped + rng.range(0, 15), 8'(rng.next()));
      pattern_unmapped_check(mapped);
      read_regs(unmapped + rng.range(0, 15), 1);
      pattern_unmapped_check(mapped);

      // every unmapped byte of the entry in one write and one read
      data.delete();
      repeat (16) data.push_back(8'(rng.next()));
      write_bytes(unmapped, data);
      pattern_unmapped_check(mapped);
      read_regs(unmapped, 16);
      pattern_unmapped_check(mapped);

      // the last byte of the window
      write_reg(`MT_PATTERN_WINDOW_END, 8'hFF);
      read_regs(`MT_PATTERN_WINDOW_END, 1);
      pattern_unmapped_check(pattern_address(`MT_PATTERN_DEPTH - 1, low));
    endtask

    task pattern_unmapped_check(int mapped);
      pattern_read_status();
      read_regs(mapped, 1);
      pattern_read_status();
      if (pattern_source_now != 0) begin
        write_reg(`MT_REG_COUNTER_CLEAR, 8'h80);
        pattern_read_status();
      end
    endtask

    // Refused accesses in the cycle in which the generator takes and gives
    // up the memory, an access in the first cycle after reset, and a reset
    // in the middle of a snapshot capture
    task test_pattern_refused();
      bit [11:0] links;
      bit [11:0] source;
      bit [11:0] enable;
      bit [7:0]  data [$];
      longint    target_period;
      longint    start;
      longint    at;
      longint    release_at;
      bring_up();
      links = pattern_links(1, 2);
      pattern_load(0, 15, links);
      enable = active.link_enable & ~links;
      data = '{8'(enable), 8'(enable >> 8)};
      write_bytes(`MT_REG_LINK_ENABLE_LO, data);
      shadow.link_enable = enable;
      write_reg(`MT_REG_LOCK_N, 8'd5);
      shadow.lock_n = 5;

      // Steps 0 and 2 hand the memory to the generator, 1 and 3 take it
      // back. The byte's row is read in cycle 0 of the target token in steps
      // 0 and 1, and in cycle 1 in steps 2 and 3.
      for (int step = 0; step < 4; step++) begin
        source = (step % 2 == 0) ? links : 12'h000;
        data = '{8'(source), 8'(source >> 8)};
        write_bytes(`MT_REG_PATTERN_SOURCE_LO, data);
        commit(300, target_period);
        at = u_source.phase0_of(target_period) + step / 2;
        start = at + 1 - 6 - u_i2c.read_ack_delay();
        if (start < cycle + 4) $fatal(1, "window read planned too late");
        read_regs(pattern_address(rng.range(0, 15), 0) + rng.range(0, 3), 1, start);
        wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
        activate(u_source.phase0_of(target_period) + L, shadow);
        pattern_source_now = source;
        pattern_read_status();
        write_reg(pattern_address(0, 0), 8'h5A);
        pattern_read_status();
        write_reg(`MT_REG_COUNTER_CLEAR, 8'h80);
        pattern_read_status();
      end

      // Unmapped bytes without the generator, with it, and without it again
      for (int step = 0; step < 3; step++) begin
        if (step > 0) pattern_commit(step == 1 ? links : 12'h000, pattern_length_now, pattern_slip_now,
                                     pattern_header_now);
        pattern_unmapped(links);
      end
      pattern_read_back(0, 15, links);

      // a read of the memory that starts in the first cycle after reset;
      // no reset clears the memory
      release_at = u_source.phase0_of(u_source.period_next() + 30) - 2;
      reset_block(release_at - rng.range(3, 40), release_at);
      read_regs(pattern_address(1, 0), 4, release_at + 2);
      after_reset();
      pattern_read_back(1, 2, links);

      // a reset in the middle of a snapshot capture
      snapshot_arm(1'b0, 7'h00, 3, 0);
      wait_periods(20);
      release_at = cycle + rng.range(20, 32);
      reset_block(release_at - 10, release_at);
      after_reset();
      snapshot_status();
      snapshot_entries(0, 2, 1'b0);
    endtask

    // After a block reset: the reset values, then a new table committed, so
    // that the frames and the monitor's table agree again
    task after_reset();
      mt_tb_config next;
      u_source.fcmd_plan[u_source.period_next() + 4] = `MT_FCMD_CROSSING_RESET;
      wait_periods(10);
      shadow.set_reset();
      active.set_reset();
      next = new();
      next.draw(rng, MAX_LINKS, '0);
      next.tag_offset = u_source.fe_delay;
      write_settings(next);
      next.gain = shadow.gain;
      next.threshold = shadow.threshold;
      next.clear_encoder();
      shadow.copy_from(next);
      commit_and_wait();
      pattern_source_now = '0;
    endtask

    // Both sources with every trigger kind they allow, refused pairs, POST 0
    // and 15, triggers on the first armed crossing, on a training frame and in
    // the cycle of a stop, arming again, and reads of empty entries and while armed
    task test_snapshot_triggers();
      int kinds_input [2] = '{0, 1};
      int kinds_output [5] = '{0, 2, 3, 4, 5};
      longint at;
      int crossing;
      int period;
      bring_up(FIELD_FLAGS);

      // refused pairs
      snapshot_arm(1'b0, 7'h04, 0, 0);
      snapshot_status();
      snapshot_arm(1'b1, 7'h02, 0, 0);
      snapshot_status();

      // the crossing and the link kinds of the input words
      foreach (kinds_input[i]) begin
        crossing = crossing_ahead(250);
        snapshot_arm(1'b0, 7'h01 << kinds_input[i], i ? 15 : 0, crossing);
        if (kinds_input[i] == `MT_TRIGGER_LINK) begin
          wait_periods(10);
          u_source.link_state[rng.range(0, 11)] = LINK_DEAD_ZERO;
          wait_periods(60);
        end else begin
          wait_crossing(crossing, 30);
        end
        foreach (u_source.link_state[j]) u_source.link_state[j] = LINK_ALIVE;
        snapshot_status();
        snapshot_entries(rng.range(0, 15), 2, 1'b1);
        wait_periods(40);
      end

      // the kinds of the output frames
      foreach (kinds_output[i]) begin
        crossing = crossing_ahead(250);
        snapshot_arm(1'b1, 7'h01 << kinds_output[i], rng.chance(50) ? 0 : 15, crossing);
        if (kinds_output[i] == 0) wait_crossing(crossing, 10);
        case (kinds_output[i])
          `MT_TRIGGER_FLAG_FIRST:     u_source.link_state[rng.range(0, 11)] = LINK_DEAD_ZERO;
          `MT_TRIGGER_FLAG_FIRST + 1: u_source.cells.kind = CELLS_ZERO;
          `MT_TRIGGER_FLAG_FIRST + 3: u_source.slot_plan[u_source.period_next() + 20] = SLOT_MISSING;
          default: ;
        endcase
        wait_periods(40);
        foreach (u_source.link_state[j]) u_source.link_state[j] = LINK_ALIVE;
        u_source.cells.kind = CELLS_SHOWER;
        wait_periods(40);
        // a run that nothing triggered ends with the stop
        write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h04);
        wait_periods(2);
        snapshot_status();
        snapshot_entries(rng.range(0, 15), 1, 1'b1, MAX_LINKS);
      end

      // a trigger on a training frame by its crossing number
      period = 250;
      crossing = crossing_ahead(period);
      u_source.fcmd_plan[u_source.period_next() + period] = `MT_FCMD_OUT_LINK_RESET;
      snapshot_arm(1'b1, 7'h01, 2, crossing);
      wait_crossing(crossing, 20);
      snapshot_status();
      snapshot_entries(0, 16, 1'b0);

      // the first armed crossing (manual trigger with the arm), POST 0, then
      // arming again while armed, and a window read while armed
      snapshot_arm(1'b0, 7'h00, 0, 0, 8'h03);
      wait_periods(10);
      snapshot_status();
      snapshot_entries(0, 2, 1'b1);
      snapshot_arm(1'b0, 7'h00, 15, 0);
      wait_periods(3);
      snapshot_arm(1'b1, 7'h00, 15, 0);
      read_regs(snapshot_address(0, 56), 2);
      write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h02);
      wait_periods(40);
      snapshot_status();
      snapshot_entries(0, 16, 1'b0);

      // a trigger in the cycle of a stop: the stop lands in cycle 7 of the
      // token whose input entry ends there and whose crossing triggers
      crossing = crossing_ahead(400);
      snapshot_arm(1'b0, 7'h01, 15, crossing);
      at = u_source.phase0_of(u_source.period_of_crossing(crossing)) + `MT_TP_SNAP_INPUT_END;
      write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h04, at - 6);
      wait_periods(10);
      snapshot_status();
      snapshot_entries(0, 16, 1'b0);
    endtask

    // The self-test as a user runs it: patterns loaded and read back, every
    // link switched to the generator, the output frames captured and read back
    task test_pattern_self_test();
      bring_up();
      pattern_load(0, 15, 12'hFFF);
      pattern_read_back(0, 15, 12'hFFF);
      pattern_switch_on(12'hFFF, 4, rng.range(0, 31), 1);
      wait_periods(30);
      snapshot_arm(1'b1, 7'h00, 15, 0, 8'h03);
      wait_periods(30);
      snapshot_status();
      snapshot_entries(0, 16, 1'b1, active.out_links);
      pattern_read_status();
      pattern_commit('0, 4, 0, 1);
      pattern_read_back(0, 3, 12'hFFF);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
    endtask

    // 20,000 crossings with every link on the generator and the frame CRC on
    task pattern_long(bit threshold);
      if (threshold) bring_up_threshold(FIELD_TAG | FIELD_CRC);
      else bring_up(FIELD_TAG | FIELD_CRC);
      pattern_load(0, 15, 12'hFFF);
      pattern_switch_on(12'hFFF, 4, rng.range(0, 31), 1);
      latency_reset();
      latency_from = cycle;
      repeat (40) begin
        wait_periods(500);
        if (rng.chance(20)) pattern_read_status();
      end
      report_latency("over 20000 crossings from the generator");
      pattern_read_status();
    endtask

    task test_pattern_long_encoder();
      pattern_long(1'b0);
    endtask

    task test_pattern_long_threshold();
      pattern_long(1'b1);
    endtask

    // Output frames triggered by the truncation flag: threshold-sum records
    // of about twice P, so that the queue fills and records are cut. The
    // status is read after the stop only, since the model does not fix a
    // read of it close to an entry's end while the run is armed.
    task test_snapshot_truncation();
      int post;
      bring_up_threshold(FIELD_TAG | FIELD_FLAGS);
      set_load(0.5);
      wait_periods(20);
      post = rng.range(0, 15);
      snapshot_arm(1'b1, 7'h01 << (`MT_TRIGGER_FLAG_FIRST + 2), post, 0);
      wait_periods(30);
      set_load(2.0);
      wait_periods(60);
      write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h04);
      wait_periods(2);
      snapshot_status();
      snapshot_entries(0, 16, 1'b0);
      snapshot_entries(rng.range(0, 15), 1, 1'b1, active.out_links);
      set_load(0.5);
      wait_periods(40);
      report_stream("snapshot_truncation");
    endtask

    task run_pattern_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "pattern_lengths":        test_pattern_lengths();
        "pattern_mix":            test_pattern_mix();
        "pattern_switch":         test_pattern_switch();
        "pattern_crossing_reset": test_pattern_crossing_reset();
        "pattern_parity":         test_pattern_parity();
        "pattern_refused":        test_pattern_refused();
        "snapshot_triggers":      test_snapshot_triggers();
        "pattern_self_test":      test_pattern_self_test();
        "pattern_long_encoder":   test_pattern_long_encoder();
        "pattern_long_threshold": test_pattern_long_threshold();
        "snapshot_truncation":    test_snapshot_truncation();
        default:                  found = 1'b0;
      endcase
    endtask
