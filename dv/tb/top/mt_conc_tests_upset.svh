// Upset tests of the threshold-sum record stream, included inside mt_conc_tests

    // Record length upsets
    //
    // Each injection flips a count or map bit of an empty record while the
    // queue is held within 27 bits of BUF_DEPTH x P, so that a longer record
    // would take the room of later ones. The buffer must find the record's
    // map count, count field and length in disagreement and cut it to no
    // cells, so that it keeps its place and every later record arrives
    // unmoved. Records are 69 + 28 k bits (every cell of the first k links
    // above threshold), planned from the queue rules of the specification.
    localparam int RECORD_FULL_W = `MT_REC_EMPTY_W + `MT_CELLS * `MT_CODE_W;
    localparam int RECORD_LINK_W = `MT_CELLS_PER_LINK * `MT_CODE_W;
    localparam int RECORD_SLACK = RECORD_LINK_W - 1;

    mt_tb_config         record_table;
    mt_tb_config         record_layouts [$];
    int                  record_capacity;
    int                  record_cap;
    longint              record_period;
    int                  record_queue;
    int                  queue_before [longint];
    int                  length_of [longint];
    bit                  frame_wanted [longint];
    bit [FRAME_BITS-1:0] frame_expected [longint];
    bit [FRAME_BITS-1:0] frame_block [longint];

    // One entry per injection
    longint              upset_period [$];
    longint              upset_first [$];
    longint              upset_last [$];
    longint              upset_cycle [$];
    record_register_e    upset_register [$];
    int                  upset_bit [$];
    string               upset_name [$];
    int                  upsets_changed;

    function int queue_take(int waiting);
      return (waiting < record_cap) ? waiting : record_cap;
    endfunction

    function int record_room();
      return record_capacity - (record_queue - queue_take(record_queue));
    endfunction

    function int record_length(int links);
      return `MT_REC_EMPTY_W + RECORD_LINK_W * links;
    endfunction

    function int links_fitting(int room);
      int links;
      links = (room - `MT_REC_EMPTY_W) / RECORD_LINK_W;
      return (links > `MT_IN_LINKS) ? `MT_IN_LINKS : links;
    endfunction

    function longint frame_cycle(longint period);
      return u_source.phase0_of(period) + L;
    endfunction

    // The record of the next period: the cells of links 0 to links - 1 above
    // threshold and the others below. The plan never cuts a record.
    function void plan_record(int links);
      int length;
      length = record_length(links);
      if (length > record_room())
        $fatal(1, "record of %0d bits planned into %0d bits of room", length, record_room());
      queue_before[record_period] = record_queue;
      length_of[record_period] = length;
      u_source.cells.plan_load(record_period, record_layouts[links], (links == 0) ? `MT_REC_EMPTY_W : RECORD_FULL_W);
      record_queue = record_queue - queue_take(record_queue) + length;
      record_period++;
    endfunction

    // Room left for the record after the next two, the next one empty and
    // the one after of this many links
    function int room_after(int links);
      int waiting;
      waiting = record_queue - queue_take(record_queue) + `MT_REC_EMPTY_W;
      waiting = waiting - queue_take(waiting) + record_length(links);
      return record_capacity - (waiting - queue_take(waiting));
    endfunction

    // Fill the queue, flip a bit of the empty record n, keep the queue full
    // after it and drain it again. Record n + 1 is the smallest that leaves
    // record n + 2 at most a full record and 27 bits of room, so that record
    // n + 2 fills the queue to within 27 bits too.
    function void plan_upset(record_register_e flipped, string name, int position, int flip_bit);
      int     links;
      int     drain;
      longint n;
      repeat (record_capacity / (RECORD_FULL_W - record_cap) + BUF_DEPTH + 3)
        plan_record(links_fitting(record_room()));
      n = record_period;
      plan_record(0);
      links = 0;
      while (links < `MT_IN_LINKS && record_length(links + 1) <= record_room() &&
             room_after(links) > RECORD_FULL_W + RECORD_SLACK)
        links++;
      plan_record(links);
      repeat (BUF_DEPTH + 4) plan_record(links_fitting(record_room()));

      // Empty records, until the block's queue is drained as well even when
      // the flip left it up to two full records longer
      drain = (record_capacity + 2 * RECORD_FULL_W) / (record_cap - `MT_REC_EMPTY_W) + 3;
      repeat (drain) plan_record(0);

      upset_period.push_back(n);
      upset_first.push_back(n - BUF_DEPTH - 3);
      upset_last.push_back(record_period - 1);
      upset_cycle.push_back(u_source.phase0_of(n) + position);
      upset_register.push_back(flipped);
      upset_bit.push_back(flip_bit);
      upset_name.push_back($sformatf("%s[%0d]", name, flip_bit));
    endfunction

    // Expected frames of the judged periods, read again here because the
    // scoreboard keeps its own private
    function void load_window_frames();
      string               path;
      int                  fd;
      string               line;
      string               words [$];
      longint              at;
      bit [FRAME_BITS-1:0] frame;
      if (!$value$plusargs("expected=%s", path)) path = "expected.txt";
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot read the expected file %s", path);
      while (!$feof(fd)) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        mt_tb_log::split(line, words);
        if (words.size() != 2 + MAX_LINKS || words[0] != "frame") continue;
        at = words[1].atoi();
        if (!frame_wanted.exists(at)) continue;
        frame = '0;
        for (int k = 0; k < MAX_LINKS; k++) frame[32*k+:32] = words[2+k].atohex();
        frame_expected[at] = frame;
      end
      $fclose(fd);
    endfunction

    task capture_frames();
      bit [FRAME_BITS-1:0] frame;
      forever begin
        @(negedge clk);
        if (m_link_strobe === 1'b1 && frame_wanted.exists(cycle)) begin
          frame = '0;
          frame[MAX_LINKS*32-1:0] = m_link_data;
          frame_block[cycle] = frame;
        end
      end
    endtask

    // The scoreboard leaves frames n and n + 1 to this test, and the payload,
    // record pointer and frame CRC of the frames after them up to the end of
    // the drain. The CRC covers the shifted payload, so the model's cannot
    // match, and window_crc checks it against the block's own frame instead.
    function void mask_window(int index);
      bit [FRAME_BITS-1:0] mask;
      longint              at;
      mask = '0;
      for (int b = 0; b < record_cap; b++) mask[record_table.field_start[`MT_FIELD_PAYLOAD]+b] = 1'b1;
      for (int b = 0; b < `MT_POINTER_W; b++) mask[record_table.field_start[`MT_FIELD_POINTER]+b] = 1'b1;
      if (record_table.field_enable[`MT_FIELD_CRC])
        for (int b = 0; b < `MT_CRC_W; b++) mask[record_table.field_start[`MT_FIELD_CRC]+b] = 1'b1;
      for (longint p = upset_period[index]; p <= upset_last[index]; p++) begin
        at = frame_cycle(p);
        if (!frame_expected.exists(at)) $fatal(1, "the expected file has no frame at cycle %0d", at);
        scoreboard_mask[at] = (p < upset_period[index] + 2) ? '1 : mask;
        scoreboard_fill[at] = frame_expected[at] & scoreboard_mask[at];
      end
    endfunction

    // An upset ahead of the CRC stage leaves every frame's CRC right for what
    // the frame carries. Returns the number of frames checked.
    function int window_crc(int index, string what);
      bit [FRAME_BITS-1:0] frame;
      int                  checked;
      int                  wrong;
      if (!record_table.field_enable[`MT_FIELD_CRC]) return 0;
      checked = 0;
      wrong = 0;
      for (longint p = upset_period[index]; p <= upset_last[index]; p++) begin
        frame = frame_block[frame_cycle(p)];
        if (!crc_holds(frame, record_table)) begin
          if (wrong == 0)
            tb_log.error($sformatf("%s: the frame of crossing %0d has CRC %04h, its own bits give %04h", what,
                                   u_source.crossing_at(u_source.phase0_of(p)),
                                   frame[record_table.field_start[`MT_FIELD_CRC]+:`MT_CRC_W],
                                   frame_crc(frame, record_table)));
          wrong++;
        end
        checked++;
      end
      return checked;
    endfunction

    function int stream_field(ref bit bits [$], input int first, input int width);
      int value;
      value = 0;
      for (int b = 0; b < width; b++) value[b] = bits[first+b];
      return value;
    endfunction

    function void judge_upset(int index);
      longint              n;
      longint              at;
      string               what;
      bit [FRAME_BITS-1:0] expected;
      bit [FRAME_BITS-1:0] got;
      int                  start;
      int                  taken;
      int                  pointer;
      int                  position;
      int                  crossing;
      int                  count;
      int                  shift;
      int                  at_shift;
      bit                  shift_found;
      bit                  model_bits [$];
      bit                  block_bits [$];
      int                  model_from [longint];
      int                  block_from [longint];
      int                  block_taken [longint];
      longint              period_of [int];
      int                  start_of [longint];
      longint              full_until;
      longint              record_p;
      int                  later_start;
      int                  want;
      int                  checked;
      longint              checked_bits;
      int                  flags_checked;
      bit                  changed;
      int                  records_wrong;
      int                  flags_wrong;
      int                  pointers_wrong;
      int                  fill_wrong;
      int                  crc_checked;
      int                  record_wrong;

      n = upset_period[index];
      what = $sformatf("upset %0d (%s at cycle %0d, record of crossing %0d)", index, upset_name[index],
                       upset_cycle[index], u_source.crossing_at(u_source.phase0_of(n)));
      start = record_table.field_start[`MT_FIELD_PAYLOAD];

      if (!record_flip_before.exists(upset_cycle[index])) begin
        tb_log.error($sformatf("%s: the flip was not made", what));
        return;
      end
      if (record_flip_before[upset_cycle[index]] != 0)
        tb_log.error($sformatf("%s: the register held %0h, not the empty record", what,
                               record_flip_before[upset_cycle[index]]));

      for (longint p = upset_first[index] - BUF_DEPTH - 3; p <= upset_last[index]; p++)
        period_of[u_source.crossing_at(u_source.phase0_of(p))] = p;

      // The model's stream, from the bits the planned queue gives each frame
      for (longint p = upset_first[index]; p <= upset_last[index]; p++) begin
        at = frame_cycle(p);
        if (!frame_expected.exists(at) || !frame_block.exists(at)) begin
          tb_log.error($sformatf("%s: no frame of crossing %0d at cycle %0d to judge", what,
                                 u_source.crossing_at(u_source.phase0_of(p)), at));
          return;
        end
        expected = frame_expected[at];
        model_from[p] = model_bits.size();
        taken = queue_take(queue_before[p]);
        for (int b = 0; b < taken; b++) model_bits.push_back(expected[start+b]);
        for (int b = taken; b < record_cap; b++)
          if (expected[start+b]) begin
            tb_log.error($sformatf("%s: the expected frame at cycle %0d has payload past the %0d bits the queue gives",
                                   what, at, taken));
            return;
          end
        if (record_table.field_value(expected, `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1)
          tb_log.error($sformatf("%s: the expected frame at cycle %0d has the truncation flag, the plan cuts nothing",
                                 what, at));
      end

      // Its records, from the first record pointer on, each of the length its
      // period was planned for
      position = -1;
      for (longint p = upset_first[index]; p <= n && position < 0; p++) begin
        pointer = record_table.field_value(frame_expected[frame_cycle(p)], `MT_FIELD_POINTER);
        if (pointer != `MT_POINTER_NONE) position = model_from[p] + pointer;
      end
      if (position < 0) begin
        tb_log.error($sformatf("%s: no record pointer in the expected frames before the upset", what));
        return;
      end
      while (position + `MT_REC_HDR_W <= model_bits.size()) begin
        crossing = stream_field(model_bits, position, `MT_CNUM_W);
        count    = stream_field(model_bits, position + `MT_CNUM_W, `MT_REC_COUNT_W);
        if (!period_of.exists(crossing) || length_of[period_of[crossing]] != `MT_REC_EMPTY_W + `MT_CODE_W * count) begin
          tb_log.error($sformatf("%s: expected stream has a record of crossing %0d with %0d cells at bit %0d, not planned",
                                 what, crossing, count, position));
          return;
        end
        start_of[period_of[crossing]] = position;
        position += `MT_REC_EMPTY_W + `MT_CODE_W * count;
      end
      if (!start_of.exists(n) || !start_of.exists(n + 2)) begin
        tb_log.error($sformatf("%s: the expected stream does not reach the record after the next", what));
        return;
      end

      // The block's stream. Up to frame n + 1 the block's queue is the
      // model's, and a frame that the model's queue fills is filled in the
      // block too, since the flip leaves records n and n + 1 at most a few
      // hundred bits shorter or longer than a queue held near full.
      full_until = upset_first[index];
      while (full_until <= upset_last[index] && (full_until <= n + 1 || queue_before[full_until] >= record_cap)) begin
        block_from[full_until] = block_bits.size();
        block_taken[full_until] = queue_take(queue_before[full_until]);
        got = frame_block[frame_cycle(full_until)];
        for (int b = 0; b < block_taken[full_until]; b++) block_bits.push_back(got[start+b]);
        full_until++;
      end

      // The shift: the first record pointer past frame n + 2 that names a
      // record of crossing n + 2 or later
      shift_found = 1'b0;
      for (longint p = n + 3; p < full_until && !shift_found; p++) begin
        pointer = record_table.field_value(frame_block[frame_cycle(p)], `MT_FIELD_POINTER);
        if (pointer == `MT_POINTER_NONE) continue;
        if (pointer >= record_cap) begin
          tb_log.error($sformatf("%s: the frame of crossing %0d has record pointer %0d, past P", what,
                                 u_source.crossing_at(u_source.phase0_of(p)), pointer));
          return;
        end
        position = block_from[p] + pointer;
        crossing = stream_field(block_bits, position, `MT_CNUM_W);
        if (!period_of.exists(crossing) || !start_of.exists(period_of[crossing])) begin
          tb_log.error($sformatf("%s: the record pointer of the frame of crossing %0d gives a record of crossing %0d",
                                 what, u_source.crossing_at(u_source.phase0_of(p)), crossing));
          return;
        end
        if (period_of[crossing] < n + 2) continue;
        shift = position - start_of[period_of[crossing]];
        shift_found = 1'b1;
      end
      if (!shift_found) begin
        tb_log.error($sformatf("%s: no record pointer of the block's frames names a record after the next", what));
        return;
      end

      for (longint p = full_until; p <= upset_last[index]; p++) begin
        block_from[p] = block_bits.size();
        block_taken[p] = queue_take(queue_before[p] + shift);
        got = frame_block[frame_cycle(p)];
        for (int b = 0; b < block_taken[p]; b++) block_bits.push_back(got[start+b]);
      end

      // Record n: the buffer finds its map count, count field and length in
      // disagreement and cuts it to the smallest, which for an empty record
      // is the record itself with its own truncation bit, and flags frame n.
      // It can never grow, so nothing after it moves.
      record_wrong = 0;
      for (int b = 0; b < `MT_REC_EMPTY_W; b++) begin
        want = (b == `MT_CNUM_W + `MT_REC_COUNT_W) ? 1 : model_bits[start_of[n]+b];
        if (start_of[n] + b >= block_bits.size() || block_bits[start_of[n]+b] != want) begin
          if (record_wrong == 0)
            tb_log.error($sformatf("%s: the record differs from the empty record with its truncation bit at its bit %0d",
                                   what, b));
          record_wrong++;
        end
      end
      if (shift != 0) begin
        tb_log.error($sformatf("%s: later records moved by %0d bits, the record must not grow", what, shift));
        record_wrong++;
      end
      if (!(record_table.field_value(frame_block[frame_cycle(n)], `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1)) begin
        tb_log.error($sformatf("%s: the frame of its crossing has no truncation flag", what));
        record_wrong++;
      end

      // Every record but n and n + 1 bit for bit, the earlier ones in their
      // place and the later ones at the shift
      checked = 0;
      checked_bits = 0;
      records_wrong = 0;
      foreach (start_of[p]) begin
        if (p == n || p == n + 1) continue;
        at_shift = (p < n) ? 0 : shift;
        for (int b = 0; b < length_of[p]; b++) begin
          if (start_of[p] + b >= model_bits.size() || start_of[p] + at_shift + b >= block_bits.size()) break;
          if (block_bits[start_of[p]+at_shift+b] != model_bits[start_of[p]+b]) begin
            if (records_wrong == 0)
              tb_log.error($sformatf("%s: record of crossing %0d differs from the model's at its bit %0d (shift %0d bits)",
                                     what, u_source.crossing_at(u_source.phase0_of(p)), b, at_shift));
            records_wrong++;
            break;
          end
          if (p > n) checked_bits++;
          if (p > n && b == length_of[p] - 1) checked++;
        end
      end

      // Record pointers and fill bits of the frames from frame n on, and the
      // truncation flags from frame n + 1 on. Record n + 1 starts somewhere
      // between the starts of records n and n + 2, where no pointer can be
      // foretold.
      later_start = start_of[n+2] + shift;
      flags_checked = 0;
      flags_wrong = 0;
      pointers_wrong = 0;
      fill_wrong = 0;
      for (longint p = n; p <= upset_last[index]; p++) begin
        got = frame_block[frame_cycle(p)];
        expected = frame_expected[frame_cycle(p)];
        if (p >= n + 1) begin
          if ((record_table.field_value(got, `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1) !=
              (record_table.field_value(expected, `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1)) begin
            if (flags_wrong == 0)
              tb_log.error($sformatf("%s: the frame of crossing %0d has truncation flag %0d, the model %0d", what,
                                     u_source.crossing_at(u_source.phase0_of(p)),
                                     record_table.field_value(got, `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1,
                                     record_table.field_value(expected, `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1));
            flags_wrong++;
          end
          flags_checked++;
        end
        for (int b = block_taken[p]; b < record_cap; b++)
          if (got[start+b]) begin
            if (fill_wrong == 0)
              tb_log.error($sformatf("%s: the frame of crossing %0d has payload bit %0d set past the queue", what,
                                     u_source.crossing_at(u_source.phase0_of(p)), b));
            fill_wrong++;
            break;
          end
        pointer = record_table.field_value(got, `MT_FIELD_POINTER);
        want = `MT_POINTER_NONE;
        foreach (start_of[r]) begin
          if (r == n + 1) continue;
          position = start_of[r] + ((r < n + 2) ? 0 : shift);
          if (want == `MT_POINTER_NONE && position >= block_from[p] && position < block_from[p] + block_taken[p])
            want = position - block_from[p];
        end
        if (pointer != want && !(pointer < want && block_from[p] + pointer > start_of[n] &&
                                 block_from[p] + pointer < later_start)) begin
          if (pointers_wrong == 0)
            tb_log.error($sformatf("%s: the frame of crossing %0d has record pointer %0d, the stream gives %0d", what,
                                   u_source.crossing_at(u_source.phase0_of(p)), pointer, want));
          pointers_wrong++;
        end
      end

      changed = shift != 0;
      for (int b = start_of[n]; b < start_of[n+2] && !changed; b++)
        if (block_bits[b] != model_bits[b]) changed = 1'b1;
      upsets_changed += changed;
      crc_checked = window_crc(index, what);
      $display("record_length_upset: %s: records of the two crossings %s, record cut and flagged %s, later records shifted by %0d bits, %0d later records (%0d bits) equal to the model's, %0d differ, %0d of %0d truncation flags differ, %0d record pointers and %0d fills wrong, %0d frame CRCs checked",
               what, changed ? "changed" : "unchanged", (record_wrong == 0) ? "as specified" : "wrongly", shift,
               checked, checked_bits, records_wrong, flags_wrong, flags_checked, pointers_wrong, fill_wrong,
               crc_checked);
      if (records_wrong + flags_wrong + pointers_wrong + fill_wrong != 0)
        tb_log.error($sformatf("%s: %0d later records, %0d truncation flags, %0d record pointers and %0d fills differ from the model's stream",
                               what, records_wrong, flags_wrong, pointers_wrong, fill_wrong));
      if (checked < BUF_DEPTH)
        tb_log.error($sformatf("%s: only %0d later records compared", what, checked));
    endfunction

    // Count registers of the selector, and the cycles after the crossing's
    // strobe in which a flip reaches the edge that reads the register's value
    // for the record
    record_register_e    count_registers [4] = '{RECORD_COUNT, RECORD_HALF_COUNT, RECORD_PACKED_COUNT,
                                                 RECORD_FIELD_COUNT};
    string               count_names [4] = '{"count_reg", "half_count_reg", "packed_count_reg",
                                             "record_reg count field"};
    int                  count_positions [4] = '{46, 47, 53, 59};
    int                  map_position = 26;

    // Bring-up in the threshold-sum mode, every link enabled. The gains and
    // thresholds keep their reset values (1.0 and 4095), which the cell
    // source can both meet and miss, to save the I2C time of 192 bytes.
    task bring_up_records(output longint target_period);
      mt_tb_config next;
      start_threshold_watch();
      power_up();
      next = new();
      next.draw_link_settings(rng);
      next.link_enable = '1;
      next.draw_frame_words(rng);
      if (MAX_LINKS <= 5) begin
        poisson_table(next, MAX_LINKS);
      end else begin
        draw_threshold_table(next, FIELD_TAG, 100);
      end
      next.tag_offset = u_source.fe_delay;
      write_settings(next);
      record_table = new();
      record_table.copy_from(next);
      record_cap = next.payload_cap;
      record_capacity = BUF_DEPTH * record_cap;

      shadow.copy_from(next);
      commit(400, target_period);
      switch_at = u_source.phase0_of(target_period) + L;
      watch.plan_table(switch_at, next);
      watch.plan_check(switch_at, 1'b0, 1'b1);
      watch.plan_resync(switch_at);
      record_period = target_period;
      record_queue = 0;
    endtask

    // Flips, expected frames and the scoreboard's masks of every planned
    // injection, then the commit's crossing
    task arm_record_flips();
      if (WITH_DUT != 0) begin
        foreach (upset_period[i]) begin
          for (longint p = upset_first[i]; p <= upset_last[i]; p++) frame_wanted[frame_cycle(p)] = 1'b1;
          record_flip_register[upset_cycle[i]] = upset_register[i];
          record_flip_bit[upset_cycle[i]] = upset_bit[i];
        end
        load_window_frames();
        foreach (upset_period[i]) mask_window(i);
        fork
          capture_frames();
        join_none
      end

      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    task test_record_length_upset();
      mt_tb_config layout;
      longint      target_period;

      bring_up_records(target_period);
      for (int links = 0; links <= `MT_IN_LINKS; links++) begin
        layout = new();
        layout.copy_from(record_table);
        layout.link_enable = (12'd1 << links) - 12'd1;
        record_layouts.push_back(layout);
      end

      // Every injection planned ahead, from the commit's crossing on
      foreach (count_registers[k])
        for (int b = 0; b < `MT_REC_COUNT_W; b++) plan_upset(count_registers[k], count_names[k], count_positions[k], b);
      plan_upset(RECORD_MAP, "map_reg", map_position, rng.range(0, `MT_CELLS - 1));
      repeat (4) plan_record(0);
      $display("record_length_upset: P %0d, BUF_DEPTH %0d, %0d injections over crossings from period %0d to %0d",
               record_cap, BUF_DEPTH, upset_period.size(), target_period, record_period - 1);

      arm_record_flips();
      upsets_changed = 0;
      foreach (upset_period[i]) begin
        wait_cycle(frame_cycle(upset_last[i]) + 1);
        if (WITH_DUT != 0) judge_upset(i);
      end
      wait_cycle(frame_cycle(record_period - 1) + 1);
      if (WITH_DUT != 0) begin
        if (record_flips_done != upset_period.size())
          tb_log.error($sformatf("%0d flips made, %0d planned", record_flips_done, upset_period.size()));
        $display("record_length_upset: %0d of %0d flips changed the records of their two crossings", upsets_changed,
                 upset_period.size());
      end
      report_stream("record_length_upset");
      check_planned();
    endtask

    // Count and map disagreement
    //
    // Each injection clears a count bit, sets a map bit of a cell below
    // threshold or clears one of a selected cell, in record n of its own stretch
    // of crossings. The queue is empty ahead of record n, so record n is never
    // cut for room, and the flag of a record that comes out cut can only come
    // from the disagreement.
    localparam int LATER_RECORDS = 4;

    bit [`MT_CELLS-1:0]  upset_cells [$];
    int                  upset_count_after [$];
    bit [`MT_CELLS-1:0]  upset_map_after [$];

    // At most 47 cells, so that record n also fits the smallest buffer of
    // BUF_DEPTH x P = 400 bits
    function int cells_fitting(int room);
      int cells;
      cells = (room - `MT_REC_EMPTY_W) / `MT_CODE_W;
      return (cells > `MT_CELLS - 1) ? `MT_CELLS - 1 : cells;
    endfunction

    function bit [`MT_CELLS-1:0] draw_cells(int count);
      int order [`MT_CELLS];
      int pick;
      int held;
      bit [`MT_CELLS-1:0] cells;
      foreach (order[i]) order[i] = i;
      cells = '0;
      for (int i = 0; i < count; i++) begin
        pick = rng.range(i, `MT_CELLS - 1);
        held = order[i];
        order[i] = order[pick];
        order[pick] = held;
        cells[order[i]] = 1'b1;
      end
      return cells;
    endfunction

    function bit [`MT_CELLS-1:0] lowest_cells(bit [`MT_CELLS-1:0] cells, int count);
      bit [`MT_CELLS-1:0] kept;
      int                 taken;
      kept = '0;
      taken = 0;
      for (int i = 0; i < `MT_CELLS; i++)
        if (cells[i] && taken < count) begin
          kept[i] = 1'b1;
          taken++;
        end
      return kept;
    endfunction

    // The record of the next period, with exactly these cells above threshold
    function void plan_cells(bit [`MT_CELLS-1:0] cells);
      int length;
      length = `MT_REC_EMPTY_W + `MT_CODE_W * $countones(cells);
      if (length > record_room())
        $fatal(1, "record of %0d bits planned into %0d bits of room", length, record_room());
      queue_before[record_period] = record_queue;
      length_of[record_period] = length;
      u_source.cells.plan_load(record_period, record_table, (cells == 0) ? `MT_REC_EMPTY_W : RECORD_FULL_W, cells);
      record_queue = record_queue - queue_take(record_queue) + length;
      record_period++;
    endfunction

    // Two empty records, the one of cells, a few random ones and empty ones
    // until the frame after them takes the whole queue. Frame n - 1 then
    // starts with record n - 2 at bit 0, and record n finds the queue empty.
    function void plan_disagreement(record_register_e flipped, string name, int position, int flip_bit,
                                    bit [`MT_CELLS-1:0] cells, int count_after, bit [`MT_CELLS-1:0] map_after);
      longint n;
      while (record_queue > record_cap) plan_cells('0);
      repeat (2) plan_cells('0);
      n = record_period;
      plan_cells(cells);
      repeat (LATER_RECORDS) plan_cells(draw_cells(rng.range(0, cells_fitting(record_room()))));
      while (record_queue > record_cap) plan_cells('0);

      upset_period.push_back(n);
      upset_first.push_back(n - 1);
      upset_last.push_back(record_period);
      upset_cycle.push_back(u_source.phase0_of(n) + position);
      upset_register.push_back(flipped);
      upset_bit.push_back(flip_bit);
      upset_name.push_back($sformatf("%s[%0d]", name, flip_bit));
      upset_cells.push_back(cells);
      upset_count_after.push_back(count_after);
      upset_map_after.push_back(map_after);
    endfunction

    function void plan_count_cleared(int register, int flip_bit);
      int                 count;
      bit [`MT_CELLS-1:0] cells;
      do count = rng.range(1, cells_fitting(record_capacity));
      while (!count[flip_bit]);
      cells = draw_cells(count);
      plan_disagreement(count_registers[register], count_names[register], count_positions[register], flip_bit,
                        cells, count & ~(1 << flip_bit), cells);
    endfunction

    function void plan_map_flip(bit set);
      bit [`MT_CELLS-1:0] cells;
      int                 flipped;
      cells = draw_cells(rng.range(1, cells_fitting(record_capacity)));
      do flipped = rng.range(0, `MT_CELLS - 1);
      while (cells[flipped] == set);
      plan_disagreement(RECORD_MAP, "map_reg", map_position, flipped, cells, $countones(cells),
                        cells ^ (`MT_CELLS'(1) << flipped));
    endfunction

    // Records of the periods from first - 1 on, read from the frames of the
    // periods first to last by their counts. Record first - 1 starts at bit 0
    // of frame first, and frame p never carries record p or a later one.
    // Returns 0 when the stream cannot be followed.
    function bit read_records(string what, string whose, ref bit [FRAME_BITS-1:0] frames [longint],
                              input longint first, input longint last, ref bit bits [$], ref int starts [longint],
                              ref int lengths [longint], output int pointers_wrong, output int fill_wrong);
      bit [FRAME_BITS-1:0] frame;
      int                  start;
      int                  position;
      int                  first_start;
      int                  pointer;
      int                  count;
      longint              record;
      bit                  in_record;

      start = record_table.field_start[`MT_FIELD_PAYLOAD];
      bits.delete();
      pointers_wrong = 0;
      fill_wrong = 0;
      record = first - 1;
      in_record = 1'b0;
      for (longint p = first; p <= last; p++) begin
        frame = frames[frame_cycle(p)];
        first_start = `MT_POINTER_NONE;
        position = 0;
        while (position < record_cap) begin
          if (!in_record) begin
            if (record >= p) break;
            in_record = 1'b1;
            starts[record] = bits.size();
            lengths[record] = `MT_REC_EMPTY_W;
            if (first_start == `MT_POINTER_NONE) first_start = position;
          end
          bits.push_back(frame[start+position]);
          position++;
          if (bits.size() - starts[record] == `MT_CNUM_W + `MT_REC_COUNT_W) begin
            count = stream_field(bits, starts[record] + `MT_CNUM_W, `MT_REC_COUNT_W);
            if (count > `MT_CELLS) begin
              tb_log.error($sformatf("%s: the %s stream has a record of crossing %0d with a count of %0d", what, whose,
                                     u_source.crossing_at(u_source.phase0_of(record)), count));
              return 1'b0;
            end
            lengths[record] = `MT_REC_EMPTY_W + `MT_CODE_W * count;
          end
          if (bits.size() - starts[record] == lengths[record]) begin
            in_record = 1'b0;
            record++;
          end
        end
        for (int b = position; b < record_cap; b++)
          if (frame[start+b]) begin
            if (fill_wrong == 0)
              tb_log.error($sformatf("%s: the %s frame of crossing %0d has payload bit %0d set past the queue", what,
                                     whose, u_source.crossing_at(u_source.phase0_of(p)), b));
            fill_wrong++;
            break;
          end
        pointer = record_table.field_value(frame, `MT_FIELD_POINTER);
        if (pointer != first_start) begin
          if (pointers_wrong == 0)
            tb_log.error($sformatf("%s: the %s frame of crossing %0d has record pointer %0d, the stream gives %0d", what,
                                   whose, u_source.crossing_at(u_source.phase0_of(p)), pointer, first_start));
          pointers_wrong++;
        end
      end
      if (record < last) begin
        tb_log.error($sformatf("%s: the %s stream ends inside the record of crossing %0d", what, whose,
                               u_source.crossing_at(u_source.phase0_of(record))));
        return 1'b0;
      end

      // Every record of its own crossing, so that a record that carries
      // more or fewer codes than its count shows at the next one
      for (longint r = first - 1; r < last; r++)
        if (stream_field(bits, starts[r], `MT_CNUM_W) != u_source.crossing_at(u_source.phase0_of(r))) begin
          tb_log.error($sformatf("%s: the %s stream has crossing number %0d at bit %0d, where the record of crossing %0d starts",
                                 what, whose, stream_field(bits, starts[r], `MT_CNUM_W), starts[r],
                                 u_source.crossing_at(u_source.phase0_of(r))));
          return 1'b0;
        end
      return 1'b1;
    endfunction

    function bit [`MT_CELLS-1:0] record_map(ref bit bits [$], input int first);
      bit [`MT_CELLS-1:0] map;
      for (int i = 0; i < `MT_CELLS; i++) map[i] = bits[first+`MT_REC_HDR_W+i];
      return map;
    endfunction

    function void judge_disagreement(int index);
      longint             n;
      longint             first;
      longint             last;
      string              what;
      longint             held;
      longint             wanted;
      bit                 model_bits [$];
      bit                 block_bits [$];
      int                 model_start [longint];
      int                 block_start [longint];
      int                 model_length [longint];
      int                 block_length [longint];
      int                 pointers_wrong;
      int                 fill_wrong;
      int                 count;
      int                 cut;
      bit [`MT_CELLS-1:0] map;
      bit [`MT_CELLS-1:0] kept;
      bit                 record_flag;
      bit                 frame_flag;
      int                 shift;
      int                 checked;
      longint             checked_bits;
      int                 records_wrong;
      bit                 differs;
      int                 crc_checked;

      n = upset_period[index];
      first = upset_first[index];
      last = upset_last[index];
      what = $sformatf("upset %0d (%s at cycle %0d, record of crossing %0d)", index, upset_name[index],
                       upset_cycle[index], u_source.crossing_at(u_source.phase0_of(n)));

      // The flip must meet record n in its register
      if (!record_flip_before.exists(upset_cycle[index])) begin
        tb_log.error($sformatf("%s: the flip was not made", what));
        return;
      end
      held = record_flip_before[upset_cycle[index]];
      wanted = (upset_register[index] == RECORD_MAP) ? longint'(upset_cells[index]) :
                                                       longint'($countones(upset_cells[index]));
      if (held != wanted) begin
        tb_log.error($sformatf("%s: the register held %0h, not the record's %0h", what, held, wanted));
        return;
      end

      for (longint p = first; p <= last; p++)
        if (!frame_expected.exists(frame_cycle(p)) || !frame_block.exists(frame_cycle(p))) begin
          tb_log.error($sformatf("%s: no frame of crossing %0d at cycle %0d to judge", what,
                                 u_source.crossing_at(u_source.phase0_of(p)), frame_cycle(p)));
          return;
        end

      // The model's stream must be the plan's, with nothing cut
      if (!read_records(what, "expected", frame_expected, first, last, model_bits, model_start, model_length,
                        pointers_wrong, fill_wrong))
        return;
      if (pointers_wrong + fill_wrong != 0) return;
      for (longint r = first - 1; r < last; r++)
        if (model_length[r] != length_of[r] || model_bits[model_start[r]+`MT_CNUM_W+`MT_REC_COUNT_W]) begin
          tb_log.error($sformatf("%s: the expected record of crossing %0d is %0d bits long, flag %0d, the plan gives %0d, not cut",
                                 what, u_source.crossing_at(u_source.phase0_of(r)), model_length[r],
                                 model_bits[model_start[r]+`MT_CNUM_W+`MT_REC_COUNT_W], length_of[r]));
          return;
        end
      if (record_map(model_bits, model_start[n]) != upset_cells[index]) begin
        tb_log.error($sformatf("%s: the expected record has map %012h, the plan %012h", what,
                               record_map(model_bits, model_start[n]), upset_cells[index]));
        return;
      end

      // The block's stream, followed by the counts of its own records
      if (!read_records(what, "block", frame_block, first, last, block_bits, block_start, block_length,
                        pointers_wrong, fill_wrong))
        return;

      // Record n: cut to the smaller of count and map, and flagged
      count = stream_field(block_bits, block_start[n] + `MT_CNUM_W, `MT_REC_COUNT_W);
      map = record_map(block_bits, block_start[n]);
      record_flag = block_bits[block_start[n]+`MT_CNUM_W+`MT_REC_COUNT_W];
      frame_flag = record_table.field_value(frame_block[frame_cycle(n)], `MT_FIELD_FLAGS) >> `MT_FLAG_TRUNC & 1;
      cut = ($countones(upset_map_after[index]) < upset_count_after[index]) ? $countones(upset_map_after[index]) :
                                                                              upset_count_after[index];
      kept = lowest_cells(upset_map_after[index], cut);
      if (!record_flag || !frame_flag)
        tb_log.error($sformatf("%s: check count and map disagree without a flag: count %0d against %0d cells in the map, the record carries %0d cells with record flag %0d and frame flag %0d",
                               what, upset_count_after[index], $countones(upset_map_after[index]), count, record_flag,
                               frame_flag));
      if (count != $countones(map))
        tb_log.error($sformatf("%s: the record's count is %0d, its map holds %0d cells", what, count, $countones(map)));
      if (count != cut || map != kept)
        tb_log.error($sformatf("%s: the record carries %0d cells with map %012h, the smaller of count %0d and map %0d keeps %0d with map %012h",
                               what, count, map, upset_count_after[index], $countones(upset_map_after[index]), cut,
                               kept));

      // Records before n in place, those after n at the shift, bit for bit.
      // Only record n may change, so record n + 1 is held to the model's too.
      shift = block_start[n+1] - model_start[n+1];
      checked = 0;
      checked_bits = 0;
      records_wrong = 0;
      for (longint r = first - 1; r < last; r++) begin
        if (r == n) continue;
        differs = block_length[r] != model_length[r] || block_start[r] != model_start[r] + ((r < n) ? 0 : shift);
        for (int b = 0; b < model_length[r] && !differs; b++)
          if (block_bits[block_start[r]+b] != model_bits[model_start[r]+b]) differs = 1'b1;
        if (differs) begin
          if (records_wrong == 0)
            tb_log.error($sformatf("%s: record of crossing %0d differs from the model's (shift %0d bits)", what,
                                   u_source.crossing_at(u_source.phase0_of(r)), block_start[r] - model_start[r]));
          records_wrong++;
        end else if (r > n) begin
          checked++;
          checked_bits += model_length[r];
        end
      end

      crc_checked = window_crc(index, what);
      $display("record_count_map_flag: %s: count %0d and %0d cells in the map give a record of %0d cells (map %0d), record flag %0d, frame flag %0d, later records shifted by %0d bits, %0d later records (%0d bits) equal to the model's, %0d differ, %0d record pointers and %0d fills wrong, %0d frame CRCs checked",
               what, upset_count_after[index], $countones(upset_map_after[index]), count, $countones(map),
               record_flag, frame_flag, shift, checked, checked_bits, records_wrong, pointers_wrong, fill_wrong,
               crc_checked);
      if (records_wrong + pointers_wrong + fill_wrong != 0)
        tb_log.error($sformatf("%s: %0d records, %0d record pointers and %0d fills differ from the model's stream",
                               what, records_wrong, pointers_wrong, fill_wrong));
      if (checked < LATER_RECORDS - 1)
        tb_log.error($sformatf("%s: only %0d later records compared", what, checked));
    endfunction

    task test_record_count_map_flag();
      longint target_period;

      bring_up_records(target_period);
      foreach (count_registers[k])
        for (int b = 0; b < `MT_REC_COUNT_W; b++) plan_count_cleared(k, b);
      plan_map_flip(1'b1);
      plan_map_flip(1'b0);
      repeat (4) plan_cells('0);
      $display("record_count_map_flag: P %0d, BUF_DEPTH %0d, %0d injections over crossings from period %0d to %0d",
               record_cap, BUF_DEPTH, upset_period.size(), target_period, record_period - 1);

      arm_record_flips();
      foreach (upset_period[i]) begin
        wait_cycle(frame_cycle(upset_last[i]) + 1);
        if (WITH_DUT != 0) judge_disagreement(i);
      end
      wait_cycle(frame_cycle(record_period - 1) + 1);
      if (WITH_DUT != 0 && record_flips_done != upset_period.size())
        tb_log.error($sformatf("%0d flips made, %0d planned", record_flips_done, upset_period.size()));
      report_stream("record_count_map_flag");
      check_planned();
    endtask

    // Map bits of queued records
    //
    // A map bit of the selector's record register is flipped after the
    // record's count and length were taken, so the payload buffer receives a
    // map count one off the count field and the length. The stimulus carries
    // each flip as a record_map record, the model applies the buffer's cut,
    // and the scoreboard checks every frame.
    int map_flips_planned = 0;

    // Record of the next period with these cells, one map bit of it flipped.
    // A set bit goes below the highest selected cell where there is room, so
    // that the map kept from the lowest address up changes too.
    function void plan_threshold_map_flip(bit [`MT_CELLS-1:0] cells, bit set);
      int     flipped;
      int     highest;
      longint n;
      highest = 0;
      for (int i = 0; i < `MT_CELLS; i++) if (cells[i]) highest = i;
      if (set && $countones(cells) < highest + 1) begin
        do flipped = rng.range(0, highest); while (cells[flipped]);
      end else if (set) begin
        do flipped = rng.range(0, `MT_CELLS - 1); while (cells[flipped]);
      end else begin
        do flipped = rng.range(0, `MT_CELLS - 1); while (!cells[flipped]);
      end
      n = record_period;
      plan_cells(cells);
      record_flip_register[u_source.phase0_of(n) + `MT_TP_RECORD] = RECORD_FIELD_MAP;
      record_flip_bit[u_source.phase0_of(n) + `MT_TP_RECORD] = flipped;
      record_map_plan[u_source.phase0_of(n)] = flipped;
      map_flips_planned++;
      $display("threshold_map_flip: crossing period %0d, %0d cells, map bit %0d %s, queue %0d of %0d bits before it",
               n, $countones(cells), flipped, set ? "set" : "cleared", queue_before[n], record_capacity);
    endfunction

    // Flips with the queue empty, then with the queue filled to within one
    // cell of BUF_DEPTH x P, where the flipped record itself fills it
    task test_threshold_map_flip();
      longint target_period;
      bit     set;
      bring_up_records(target_period);
      for (int k = 0; k < 4; k++) begin
        while (record_queue > record_cap) plan_cells('0);
        repeat (2) plan_cells('0);
        set = k[0];
        plan_threshold_map_flip(draw_cells(rng.range(set ? 1 : 2, cells_fitting(record_room()))), set);
        repeat (LATER_RECORDS) plan_cells(draw_cells(rng.range(0, cells_fitting(record_room()))));
      end

      for (int k = 0; k < 2; k++) begin
        repeat (record_capacity / (RECORD_FULL_W - record_cap) + BUF_DEPTH + 3)
          plan_cells(draw_cells(cells_fitting(record_room())));
        plan_threshold_map_flip(draw_cells(cells_fitting(record_room())), k == 0);
        repeat (BUF_DEPTH + 2) plan_cells(draw_cells(cells_fitting(record_room())));
        while (record_queue > record_cap) plan_cells('0);
      end
      repeat (4) plan_cells('0);
      $display("threshold_map_flip: P %0d, BUF_DEPTH %0d, %0d flips over crossings from period %0d to %0d",
               record_cap, BUF_DEPTH, map_flips_planned, target_period, record_period - 1);

      wait_cycle(switch_at + SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      wait_cycle(frame_cycle(record_period - 1) + 1);
      if (WITH_DUT != 0 && record_flips_done != map_flips_planned)
        tb_log.error($sformatf("%0d flips made, %0d planned", record_flips_done, map_flips_planned));
      check_planned();
    endtask

    task run_upset_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "record_length_upset":   test_record_length_upset();
        "record_count_map_flag": test_record_count_map_flag();
        "threshold_map_flip":    test_threshold_map_flip();
        default:                 found = 1'b0;
      endcase
    endtask
