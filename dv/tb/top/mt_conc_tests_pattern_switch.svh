// Links switched between the deserializer and the generator while enabled, included inside mt_conc_tests

    // Frames whose link error flag the tests know, by frame cycle
    bit     switch_flag_want [longint];
    int     switch_flags_checked = 0;
    bit     switch_watched = 1'b0;
    localparam int SWITCH_PERIODS = 120;
    int     switch_errors = 0;

    task watch_switch_flags();
      bit [FRAME_BITS-1:0] frame;
      int                  flags;
      forever begin
        @(negedge clk);
        if (m_link_strobe !== 1'b1 || !switch_flag_want.exists(cycle)) continue;
        frame = '0;
        frame[MAX_LINKS*32-1:0] = m_link_data;
        flags = active.field_value(frame, `MT_FIELD_FLAGS);
        if (flags[`MT_FLAG_LINK] != switch_flag_want[cycle])
          tb_log.error($sformatf("frame at cycle %0d (crossing %0d): link error flag %0d, expected %0d", cycle,
                                 u_source.crossing_at(cycle - L), flags[`MT_FLAG_LINK], switch_flag_want[cycle]));
        switch_flag_want.delete(cycle);
        switch_flags_checked++;
      end
    endtask

    task start_switch_watch();
      if (WITH_DUT == 0 || switch_watched) return;
      switch_watched = 1'b1;
      fork
        watch_switch_flags();
      join_none
    endtask

    // GEN_ERROR_COUNT away from its count cycle, as pattern_read_status
    // takes it, with its value for the test (0 in pass A)
    task switch_gen_errors(output int count);
      mt_i2c_request request;
      longint        start;
      int            ahead;
      ahead = 1;
      do begin
        start = u_source.phase0_of(u_source.period_next() + ahead) + 10 - 6 - u_i2c.read_ack_delay();
        ahead++;
      end while (start < cycle + 4 || start < u_i2c.idle_since + `MT_I2C_MIN_PHASE);
      request = new(I2C_READ, `MT_REG_GEN_ERROR_COUNT, 1);
      request.start_at = start;
      i2c(request);
      count = (WITH_DUT != 0) ? request.data[0] : 0;
    endtask

    // LINK_LOCKED_LO taken at slot phase 10 of `period`, when a START that
    // early can still be made; returns whether it was read
    task switch_locked_at(longint period, output bit [7:0] value, output bit done);
      mt_i2c_request request;
      longint        start;
      start = u_source.phase0_of(period) + 10 - 6 - u_i2c.read_ack_delay();
      done = start >= cycle + 4 && start >= u_i2c.idle_since + `MT_I2C_MIN_PHASE;
      value = '0;
      if (!done) return;
      request = new(I2C_READ, `MT_REG_LINK_LOCKED_LO, 1);
      request.start_at = start;
      i2c(request);
      value = (WITH_DUT != 0) ? request.data[0] : 8'h00;
    endtask

    function int tag_of(int crossing);
      return ((crossing - active.tag_offset) % CROSSINGS + CROSSINGS) % CROSSINGS % 8;
    endfunction

    // Generated streams
    //
    // The stored words of entries 0 to 7, and for each link on the generator
    // its lock and whether it delivers with the expected tag, by crossing
    // after the target (1 is T + 1)
    bit [31:0] switch_words [8][12];
    bit        switch_lock_of [12][int];
    bit        switch_clean_of [12][int];

    // Entries 0 to 7 of `links`, every word headed, one write per entry
    task switch_load(bit [11:0] links);
      bit [7:0] data [$];
      int low;
      int high;
      low = 0;
      while (!links[low]) low++;
      high = 11;
      while (!links[high]) high--;
      for (int entry = 0; entry < 8; entry++) begin
        data.delete();
        for (int j = low; j <= high; j++) begin
          switch_words[entry][j] = pattern_word(entry, 1'b1);
          for (int b = 0; b < 4; b++) data.push_back(switch_words[entry][j][8*b+:8]);
        end
        write_bytes(pattern_address(entry, low), data);
      end
    endtask

    function bit switch_follows(bit [2:0] tag, bit [2:0] last);
      return tag == 3'(last + 1) || (tag == 3'd0 && last == 3'd3);
    endfunction

    function bit [31:0] switch_generated(int link, int crossing, int entries, int header);
      bit [31:0] word;
      word = switch_words[crossing % entries][link];
      if (header != 0) word[31:28] = {1'b1, 3'(tag_of(crossing))};
      return word;
    endfunction

    // The search of `link` from T + 1 to T + count after a switch from the
    // deserializer to the generator with target T. The entry staged for T + 1
    // holds zero words, and T + 3 is the first crossing counted.
    function void switch_search(int link, int target, int entries, int slip, int header, int lock_n, int count);
      bit [31:0] captured [$];
      bit [63:0] stream;
      bit [63:0] window;
      bit [63:0] behind;
      bit [31:0] word;
      bit [31:0] earlier;
      bit [31:0] qualified;
      int        runs [32];
      int        quiet;
      int        quiet_by;
      int        leader;
      bit        locked;
      int        offset;
      int        losses;
      bit        drop;
      int        crossing;
      switch_lock_of[link].delete();
      switch_clean_of[link].delete();
      captured.push_back('0);
      foreach (runs[k]) runs[k] = 0;
      quiet = 0;
      quiet_by = -1;
      locked = 1'b0;
      offset = 0;
      losses = 0;
      for (int i = 1; i <= count; i++) begin
        crossing = (target + i) % CROSSINGS;
        stream = {(i == 1) ? 32'd0 : switch_generated(link, crossing, entries, header),
                  switch_generated(link, (crossing + 1) % CROSSINGS, entries, header)};
        captured.push_back(stream[63-slip-:32]);
        switch_lock_of[link][i] = 1'b0;
        switch_clean_of[link][i] = 1'b0;
        if (i < 3) continue;

        // qualifying offsets and runs
        window = {captured[i-1], captured[i]};
        behind = {captured[i-2], captured[i-1]};
        for (int k = 0; k < 32; k++) begin
          word = window[k+:32];
          earlier = behind[k+:32];
          qualified[k] = word[31] && switch_follows(word[30:28], earlier[30:28]);
          runs[k] = !qualified[k] ? 0 : (runs[k] < 7) ? runs[k] + 1 : 7;
        end

        // quiet crossings and the lock
        if (!locked) begin
          leader = mt_lock_rule_pkg::search_step(quiet, quiet_by, runs, 1'b1, lock_n);
          if (leader >= 0) begin
            locked = 1'b1;
            offset = leader;
            losses = 0;
          end
        end else begin
          // loss, and a second offset that follows beside the lock
          losses = qualified[offset] ? 0 : losses + 1;
          drop = losses >= shadow.loss_n;
          for (int k = 0; k < 32; k++) if (k != offset && runs[k] == 7) drop = 1'b1;
          if (drop) begin
            locked = 1'b0;
            losses = 0;
            foreach (runs[k]) runs[k] = 0;
          end
        end

        word = window[offset+:32];
        switch_lock_of[link][i] = locked;
        switch_clean_of[link][i] = locked && qualified[offset] && word[30:28] == 3'(tag_of(crossing));
      end
    endfunction

    // A commit of the pattern group with every link of `links` enabled. Its
    // target T keeps the crossing numbers from T - 2 to T + `clear` off the
    // wrap, where the tags stored for header 0 do not follow, and gives
    // T + 2 the tag `tag_two` when that is 0 to 7.
    task switch_commit(bit [11:0] source, bit [11:0] links, int length, int slip, int header, int lock_n,
                       int clear, int tag_two, output int target, output longint target_period);
      bit [7:0]  data [$];
      bit [11:0] enable;
      data = '{8'(source), 8'(source >> 8), 8'(length), 8'(slip), 8'(header)};
      write_bytes(`MT_REG_PATTERN_SOURCE_LO, data);
      if (lock_n != shadow.lock_n) begin
        write_reg(`MT_REG_LOCK_N, 8'(lock_n));
        shadow.lock_n = lock_n;
      end
      enable = active.link_enable | links;
      if (enable != shadow.link_enable) begin
        data = '{8'(enable), 8'(enable >> 8)};
        write_bytes(`MT_REG_LINK_ENABLE_LO, data);
        shadow.link_enable = enable;
      end

      target = (u_source.crossing_next() + 400) % CROSSINGS;
      if (target < 2) target = 2;
      if (target + clear + 8 >= CROSSINGS) target = target + clear + 10 - CROSSINGS;
      if (tag_two >= 0) while (tag_of(target + 2) != tag_two) target++;
      target_period = u_source.period_of_crossing(target);
      arm(target);
      if (cycle + 4 * SLOT > u_source.phase0_of(target_period))
        $fatal(1, "commit to crossing %0d armed too late", target);

      pattern_source_now = source;
      pattern_length_now = length;
      pattern_slip_now = slip;
      pattern_header_now = header;
      pattern_commits++;
      $display("switch commit %0d on crossing %0d: source %03h, length code %0d, slip %0d, header %0d, LOCK_N %0d",
               pattern_commits, target, source, length, slip, header, lock_n);
    endtask

    // One switch of `links` under showers. A switch that hands the memory to
    // the generator costs exactly one count, for T + 1, whose entry was staged
    // without it.
    //
    // The restarted links unlock on T + 1 and search from T + 3, the first
    // crossing whose three words come from the new stream. A lock needs three
    // quiet crossings and a run of LOCK_N, so none can lock before
    // T + max(LOCK_N, 3) + 2. They deliver nothing and the flag is set up to
    // T + max(LOCK_N, 3) + 1, and LINK_LOCKED_LO of T + 2 shows none of them.
    //
    // After a switch to the generator the test knows every word, so
    // switch_search gives the flag of every frame and the lock flags. A
    // stored payload that follows like a header at other offsets can delay
    // or prevent a lock there. On the deserializer's stream the flag is left
    // to the model until T + 40, and from then on every enabled link has
    // locked again and the flag is clear up to the next commit.
    //
    // A tag of 1 on T + 2 lets offset 0 qualify there at slip 0, after the
    // zero word of T + 1, and that crossing must still not count.
    task switch_once(bit [11:0] source, bit [11:0] links, int length, int slip, int header, int lock_n,
                     int tag_two, string what);
      longint    target_period;
      int        target;
      int        errors_before;
      int        expected;
      bit        generated;
      longint    first_lock;
      bit        flag;
      int        first_clean;
      bit [7:0]  locked;
      bit [7:0]  high;
      bit        read_done;
      longint    read_from;
      longint    read_until;
      bit [11:0] want;
      bit [11:0] known;
      generated = pattern_source_now == '0 && source != '0;
      expected = generated ? 1 : 0;
      errors_before = switch_errors;
      switch_commit(source, links, length, slip, header, lock_n, SWITCH_PERIODS + 10, tag_two, target,
                    target_period);

      // link error flags
      first_lock = target_period + ((lock_n > 3) ? lock_n : 3) + 2;
      if (generated)
        for (int j = 0; j < 12; j++)
          if (links[j]) switch_search(j, target, 1 << length, slip, header, lock_n, SWITCH_PERIODS);
      for (longint n = target_period + 1; n < target_period + SWITCH_PERIODS; n++) begin
        if (generated) begin
          flag = 1'b0;
          for (int j = 0; j < 12; j++) if (links[j] && !switch_clean_of[j][int'(n-target_period)]) flag = 1'b1;
          if (!flag && n < first_lock) $fatal(1, "%s: search delivers on T + %0d", what, n - target_period);
          switch_flag_want[u_source.phase0_of(n)+L] = flag;
        end else if (n < first_lock || n >= target_period + 40) begin
          switch_flag_want[u_source.phase0_of(n)+L] = n < first_lock;
        end
      end
      if (generated)
        for (int j = 0; j < 12; j++) begin
          if (!links[j]) continue;
          first_clean = 0;
          for (int i = SWITCH_PERIODS - 1; i >= 1; i--) if (switch_clean_of[j][i]) first_clean = i;
          if (first_clean != 0) $display("%s: link %0d delivers from T + %0d", what, j, first_clean);
          else $display("%s: link %0d does not deliver up to T + %0d", what, j, SWITCH_PERIODS - 1);
        end

      switch_locked_at(target_period + 2, locked, read_done);
      if (!read_done) $display("%s: LINK_LOCKED_LO of T + 2 not read, the bus was busy", what);
      else if (WITH_DUT != 0 && (locked & links[7:0]) != 0)
        tb_log.error($sformatf("%s: LINK_LOCKED_LO %02h on the crossing after the restart, links %02h", what,
                               locked, links[7:0]));

      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      mixed_cells(SWITCH_PERIODS - 20);
      switch_gen_errors(switch_errors);
      if (WITH_DUT != 0 && switch_errors - errors_before != expected)
        tb_log.error($sformatf("%s: GEN_ERROR_COUNT went from %0d to %0d, expected %0d more", what, errors_before,
                               switch_errors, expected));

      // LINK_LOCKED, from the search on every crossing the read can see
      read_from = u_source.period_next() - 3;
      read_value(`MT_REG_LINK_LOCKED_LO, locked);
      read_value(`MT_REG_LINK_LOCKED_HI, high);
      read_until = u_source.period_next();
      want = links;
      known = links;
      if (generated)
        for (int j = 0; j < 12; j++) begin
          if (!links[j]) continue;
          switch_search(j, target, 1 << length, slip, header, lock_n, int'(read_until - target_period));
          want[j] = switch_lock_of[j][int'(read_until-target_period)];
          for (longint n = read_from; n <= read_until; n++)
            if (switch_lock_of[j][int'(n-target_period)] != want[j]) known[j] = 1'b0;
        end
      if (known != links) $display("%s: LINK_LOCKED of links %03h changes during the read", what, links & ~known);
      if (WITH_DUT != 0 && (({high[3:0], locked} ^ want) & known) != '0)
        tb_log.error($sformatf("%s: LINK_LOCKED %03h, expected %03h in the links %03h", what, {high[3:0], locked},
                               want & known, known));
    endtask

    // Links on and off the generator with the header replaced and as stored.
    // Every entry carries a marker and the tag of its crossings at length 8,
    // so the stored stream has its header where the generator puts it.
    task pattern_switch_live(bit slipped, bit [11:0] links);
      int slip;
      bring_up(FIELD_FLAGS | FIELD_TAG);
      start_switch_watch();
      switch_load(links);
      switch_gen_errors(switch_errors);

      slip = slipped ? rng.range(1, 31) : 0;
      switch_once(links, links, rng.range(1, 3), slip, 1, rng.range(2, 5), 1, "to the generator, header replaced");
      switch_once('0, links, pattern_length_now, slip, 1, shadow.lock_n, -1, "back to the deserializer");
      slip = slipped ? rng.range(1, 31) : 0;
      switch_once(links, links, 3, slip, 0, rng.range(2, 5), -1, "to the generator, header as stored");
      switch_once('0, links, pattern_length_now, slip, 0, shadow.lock_n, -1, "back to the deserializer");
      pattern_read_status();
      wait_periods(30);
      if (WITH_DUT != 0) begin
        $display("switch tests: %0d link error flags checked", switch_flags_checked);
        if (switch_flag_want.size() != 0)
          tb_log.error($sformatf("%0d planned link error flags not seen", switch_flag_want.size()));
      end
    endtask

    task test_pattern_live_switch();
      pattern_switch_live(1'b0, pattern_links(2, 4));
    endtask

    task test_pattern_live_slip();
      pattern_switch_live(1'b1, pattern_links(2, 4));
    endtask

    task test_pattern_live_all();
      pattern_switch_live(1'b1, 12'hFFF);
    endtask

    // A manual trigger applied in cycle 7 of a token, in which that token's
    // input entry ends, goes to the next entry; one cycle earlier that entry
    // takes it. Output entries end at slot phase 10, where no write lands.
    task test_snapshot_trigger_end();
      longint period;
      int     crossing;
      bit [7:0] low;
      bit [7:0] high;
      bring_up();
      for (int early = 0; early < 2; early++) begin
        snapshot_arm(1'b0, 7'h00, rng.range(0, 3), 0);
        period = u_source.period_next() + 200;
        crossing = (u_source.crossing_next() + 200) % CROSSINGS;
        write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h02, u_source.phase0_of(period) + `MT_TP_SNAP_INPUT_END - early - 6);
        wait_periods(10);
        snapshot_status();
        read_value(`MT_REG_SNAPSHOT_TRIG_CROSSING_LO, low);
        read_value(`MT_REG_SNAPSHOT_TRIG_CROSSING_HI, high);
        if (WITH_DUT != 0 && {high[3:0], low} != (crossing + 1 - early) % CROSSINGS)
          tb_log.error($sformatf("manual trigger in cycle %0d of crossing %0d: trigger crossing %0d, expected %0d",
                                 `MT_TP_SNAP_INPUT_END - early, crossing, {high[3:0], low},
                                 (crossing + 1 - early) % CROSSINGS));
        snapshot_entries(0, 4, 1'b0);
      end
    endtask

    task run_pattern_switch_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "pattern_live_switch":  test_pattern_live_switch();
        "pattern_live_slip":    test_pattern_live_slip();
        "pattern_live_all":     test_pattern_live_all();
        "snapshot_trigger_end": test_snapshot_trigger_end();
        default:                found = 1'b0;
      endcase
    endtask
