// Header copies in the payload that follow like the header, included inside mt_conc_tests

    typedef enum int {
      COPY_FREE,
      COPY_HELD,
      COPY_LOOSE
    } copy_kind_e;

    // What each link must show in the frames from a front-end period on. A
    // free link delivers the cells sent, a held link gives zero cells, and a
    // loose link does either. A generated link's cells are its word of the
    // stored entry of the frame's crossing.
    longint      copy_rule_from [12][$];
    copy_kind_e  copy_rule_kind [12][$];
    bit          copy_rule_generated [12][$];
    mt_tb_config copy_reset_layout;
    mt_tb_config copy_layout;
    longint      copy_layout_from = -1;
    bit [31:0]   copy_entry_word [8];
    bit          copy_watched = 1'b0;
    int          copy_frames = 0;
    int          copy_cell_frames = 0;
    int          copy_held_words = 0;
    int          copy_free_words = 0;

    function void copy_rule(bit [11:0] links, longint from, copy_kind_e kind, bit generated = 1'b0);
      int at;
      for (int j = 0; j < `MT_IN_LINKS; j++) begin
        if (!links[j]) continue;
        at = copy_rule_from[j].size();
        while (at > 0 && copy_rule_from[j][at-1] > from) at--;
        copy_rule_from[j].insert(at, from);
        copy_rule_kind[j].insert(at, kind);
        copy_rule_generated[j].insert(at, generated);
      end
    endfunction

    function bit [6:0] copy_sent(longint period, int crossing, int link, int position, bit generated);
      bit [31:0] word;
      if (generated) begin
        word = copy_entry_word[crossing % 8];
        return word[27-7*position-:7];
      end
      if (!u_source.codes_of.exists(period)) begin
        tb_log.error($sformatf("no codes kept for front-end period %0d", period));
        return 7'h00;
      end
      return u_source.codes_of[period][`MT_CODE_W*(4*link+position)+:`MT_CODE_W];
    endfunction

    task watch_copy_frames();
      bit [FRAME_BITS-1:0] frame;
      mt_tb_config         layout;
      longint              period;
      int                  crossing;
      int                  rule;
      int                  flags;
      bit                  shown;
      bit                  missing;
      bit                  all_delivered;
      bit                  zero;
      bit                  match;
      bit [6:0]            got [4];
      bit [6:0]            sent [4];
      forever begin
        @(negedge clk);
        if (m_link_strobe !== 1'b1 || cycle <= reset_to + 1) continue;
        period = (cycle - L - u_source.grid - u_source.shift) / SLOT;
        if (u_source.phase0_of(period) != cycle - L) begin
          tb_log.error($sformatf("frame at cycle %0d belongs to no front-end period", cycle));
          continue;
        end
        crossing = u_source.crossing_at(cycle - L);
        frame = '0;
        frame[MAX_LINKS*32-1:0] = m_link_data;
        layout = (copy_layout_from >= 0 && cycle >= copy_layout_from) ? copy_layout : copy_reset_layout;
        shown = layout.mode == `MT_MODE_REPEATER;
        flags = layout.field_value(frame, `MT_FIELD_FLAGS);
        missing = 1'b0;
        all_delivered = shown;
        for (int j = 0; j < `MT_IN_LINKS; j++) begin
          rule = -1;
          for (int i = 0; i < copy_rule_from[j].size(); i++) if (copy_rule_from[j][i] <= period) rule = i;
          if (rule < 0) begin
            all_delivered = 1'b0;
            continue;
          end
          if (!shown) begin
            if (copy_rule_kind[j][rule] == COPY_HELD) missing = 1'b1;
            continue;
          end
          zero = 1'b1;
          match = 1'b1;
          for (int c = 0; c < 4; c++) begin
            got[c] = frame[layout.field_start[`MT_FIELD_PAYLOAD]+`MT_CODE_W*(4*j+c)+:`MT_CODE_W];
            sent[c] = copy_sent(period, crossing, j, c, copy_rule_generated[j][rule]);
            if (got[c] != 7'h00) zero = 1'b0;
            if (got[c] != sent[c]) match = 1'b0;
          end
          case (copy_rule_kind[j][rule])
            COPY_HELD: begin
              copy_held_words++;
              if (!zero)
                tb_log.error($sformatf("frame of crossing %0d: link %0d delivers %h %h %h %h while its copy ties",
                                       crossing, j, got[0], got[1], got[2], got[3]));
            end
            COPY_LOOSE: begin
              if (!zero && !match)
                tb_log.error($sformatf("frame of crossing %0d: link %0d gives %h %h %h %h, sent %h %h %h %h",
                                       crossing, j, got[0], got[1], got[2], got[3], sent[0], sent[1], sent[2],
                                       sent[3]));
            end
            default: begin
              copy_free_words++;
              if (!match)
                tb_log.error($sformatf("frame of crossing %0d: link %0d gives %h %h %h %h, sent %h %h %h %h",
                                       crossing, j, got[0], got[1], got[2], got[3], sent[0], sent[1], sent[2],
                                       sent[3]));
            end
          endcase
          if (!match) begin
            missing = 1'b1;
            all_delivered = 1'b0;
          end
        end
        copy_frames++;
        if (shown) copy_cell_frames++;
        if (missing && !flags[`MT_FLAG_LINK])
          tb_log.error($sformatf("frame of crossing %0d: a link misses the cells sent and the link error flag is clear",
                                 crossing));
        if (all_delivered && flags[`MT_FLAG_LINK])
          tb_log.error($sformatf("frame of crossing %0d: every link delivers and the link error flag is set",
                                 crossing));
      end
    endtask

    task start_copy_watch();
      copy_reset_layout = new();
      if (WITH_DUT == 0 || copy_watched) return;
      copy_watched = 1'b1;
      fork
        watch_copy_frames();
      join_none
    endtask

    task copy_finish(string what);
      if (WITH_DUT == 0) return;
      $display("%s: %0d frames checked, %0d with cells, %0d held and %0d free link words", what, copy_frames,
               copy_cell_frames, copy_held_words, copy_free_words);
      if (copy_cell_frames < 200 || copy_held_words < 100 || copy_free_words < 100)
        tb_log.error($sformatf("%s: too few frames checked", what));
    endtask

    // Power-up at the reset values with idle fast commands, the front end's
    // crossing numbers matching the block's from crossing 0
    task copy_power_up();
      longint release_at;
      release_at = rng.range(6, 24);
      reset_to = release_at;
      u_source.plan_reset(0, release_at);
      tb_log.stim($sformatf("reset 0 %0d", release_at));
      u_source.current.fe_count = CROSSINGS - 2;
      u_source.start(release_at + 2 + rng.range(0, 30));
      wait_cycle(release_at);
      rst_n = 1'b1;
      wait_periods(6);
    endtask

    // The repeater table, with the error flags, and nothing else changed
    task copy_repeater();
      mt_tb_config next;
      longint      target_period;
      if (MAX_LINKS < REPEATER_MIN_LINKS) $fatal(1, "the header copy tests need MAX_LINKS %0d or more",
                                                 REPEATER_MIN_LINKS);
      next = new();
      next.copy_from(shadow);
      draw_mode(next, `MT_MODE_REPEATER, FIELD_FLAGS);
      write_settings(next);
      shadow.copy_from(next);
      commit(400, target_period);
      copy_layout = new();
      copy_layout.copy_from(next);
      copy_layout_from = u_source.phase0_of(target_period) + L;
      wait_cycle(copy_layout_from + SLOT);
      activate(copy_layout_from, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    task copy_locked(bit [11:0] want, string what);
      bit [7:0] low;
      bit [7:0] high;
      read_value(`MT_REG_LINK_LOCKED_LO, low);
      read_value(`MT_REG_LINK_LOCKED_HI, high);
      if (WITH_DUT != 0 && {high[3:0], low} != want)
        tb_log.error($sformatf("%s: LINK_LOCKED %03h, expected %03h", what, {high[3:0], low}, want));
    endtask

    // Link 4 at offset 6 and two others at offsets 4 and 7 to 31 carry a
    // copy of the header in cell 4j, 4 bits below it. They never lock while
    // the copy follows, and lock at the header on a crossing without it.
    task test_lock_copy();
      bit [11:0] copies;
      bit [11:0] rest;
      int        others [$];
      longint    broken;
      u_source.keep_codes = 1'b1;
      u_source.cells.kind = CELLS_RANDOM;
      for (int j = 0; j < `MT_IN_LINKS; j++) if (j != 4) others.insert(rng.range(0, others.size()), j);
      u_source.slip[4] = 6;
      u_source.slip[others[0]] = 4;
      u_source.slip[others[1]] = rng.range(7, 31);
      copies = (12'd1 << 4) | (12'd1 << others[0]) | (12'd1 << others[1]);
      u_source.header_copy = copies;
      $display("header copies on links %03h, offsets 6, 4 and %0d", copies, u_source.slip[others[1]]);

      copy_power_up();
      start_copy_watch();
      copy_rule(copies, 0, COPY_HELD);
      copy_rule(~copies, 0, COPY_LOOSE);
      copy_rule(~copies, 20, COPY_FREE);
      wait_periods(40);
      copy_locked(~copies, "copies from crossing 0");
      repeat (4) begin
        wait_periods(rng.range(5, 40));
        copy_locked(~copies, "copies from crossing 0");
      end

      copy_repeater();
      wait_periods(20);
      copy_locked(~copies, "copies in repeater mode");

      // link 4 first, one crossing without its copy
      broken = u_source.period_next() + 3;
      u_source.header_copy_gap[broken] = 12'h010;
      copy_rule(12'h010, broken, COPY_FREE);
      wait_periods(30);
      copy_locked(~copies | 12'h010, "link 4 after a crossing without its copy");
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'h00, "link 4 after a crossing without its copy");

      // the other two on one crossing
      rest = copies & ~12'h010;
      broken = u_source.period_next() + 3;
      u_source.header_copy_gap[broken] = rest;
      copy_rule(rest, broken, COPY_FREE);
      wait_periods(30);
      copy_locked(12'hFFF, "every copy broken once");
      wait_periods(100);
      copy_locked(12'hFFF, "copies following again after the lock");
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'h00, "copies following again after the lock");

      // input link reset while the copies follow
      broken = u_source.period_next() + 3;
      u_source.fcmd_plan[broken] = `MT_FCMD_IN_LINK_RESET;
      copy_rule(copies, broken, COPY_HELD);
      copy_rule(~copies, broken, COPY_LOOSE);
      copy_rule(~copies, broken + 20, COPY_FREE);
      wait_periods(40);
      copy_locked(~copies, "copies after an input link reset");
      broken = u_source.period_next() + 3;
      u_source.header_copy_gap[broken] = copies;
      copy_rule(copies, broken, COPY_FREE);
      wait_periods(30);
      copy_locked(12'hFFF, "every copy broken after the input link reset");
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'h00, "every copy broken after the input link reset");
      copy_finish("lock_copy");
    endtask

    // Word `link` of one entry, cell 4j holding the copy {1, e} of the
    // replaced header in code bits 6:3 unless broken
    task copy_entry(int link, int entry, bit broken);
      bit [7:0]  data [$];
      bit [31:0] word;
      word = rng.next();
      word[27:24] = {!broken, 3'(entry)};
      copy_entry_word[entry] = word;
      data = '{word[7:0], word[15:8], word[23:16], word[31:24]};
      write_bytes(pattern_address(entry, link), data);
    endtask

    // The pattern group with length code 3, slip 12 and the header replaced
    task copy_pattern_commit(bit [11:0] source, output longint target_period, output int target);
      bit [7:0] data [$];
      data = '{8'(source), 8'(source >> 8), 8'd3, 8'd12, 8'd1};
      write_bytes(`MT_REG_PATTERN_SOURCE_LO, data);
      target = (u_source.crossing_next() + 400) % CROSSINGS;
      commit(400, target_period);
      pattern_source_now = source;
      pattern_length_now = 3;
      pattern_slip_now = 12;
      pattern_header_now = 1;
      pattern_commits++;
    endtask

    task copy_pattern_applied(longint target_period);
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // First period from `from` on whose crossing replays entry `entry`
    function longint copy_next_entry(longint from, longint target_period, int target, int entry);
      longint period;
      period = from;
      while ((target + period - target_period) % CROSSINGS % 8 != entry) period++;
      return period;
    endfunction

    // One link on the generator, whose entries all hold the copy at offset 8,
    // after the commit and after an input link reset; then the same with one
    // entry that breaks the copy
    task test_lock_copy_pattern();
      int        link;
      int        broken;
      bit [11:0] source;
      longint    target_period;
      int        target;
      longint    reset_period;
      longint    first_break;
      u_source.keep_codes = 1'b1;
      u_source.cells.kind = CELLS_RANDOM;
      copy_power_up();
      start_copy_watch();
      copy_rule(12'hFFF, 0, COPY_LOOSE);
      copy_rule(12'hFFF, 20, COPY_FREE);
      copy_repeater();
      link = rng.range(0, `MT_IN_LINKS - 1);
      source = 12'd1 << link;
      broken = rng.range(0, 7);
      $display("generator on link %0d, entry %0d breaks the copy in the second part", link, broken);
      for (int e = 0; e < 8; e++) copy_entry(link, e, 1'b0);
      wait_periods(10);
      copy_locked(12'hFFF, "every link on the deserializer");

      // every entry with the copy
      copy_pattern_commit(source, target_period, target);
      copy_rule(source, target_period + 1, COPY_HELD, 1'b1);
      copy_pattern_applied(target_period);
      wait_periods(20);
      copy_locked(~source, "the generator's copy at offset 8");
      reset_period = u_source.period_next() + 3;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_IN_LINK_RESET;
      copy_rule(~source, reset_period, COPY_LOOSE);
      copy_rule(~source, reset_period + 20, COPY_FREE);
      wait_periods(40);
      copy_locked(~source, "the generator's copy at offset 8 after an input link reset");
      repeat (3) begin
        wait_periods(rng.range(5, 40));
        copy_locked(~source, "the generator's copy at offset 8 after an input link reset");
      end

      // back to the deserializer, entry `broken` rewritten without the copy
      copy_pattern_commit('0, target_period, target);
      copy_rule(source, target_period + 1, COPY_LOOSE);
      copy_rule(source, target_period + 30, COPY_FREE);
      copy_pattern_applied(target_period);
      copy_entry(link, broken, 1'b1);
      wait_periods(30);
      copy_locked(12'hFFF, "back on the deserializer");

      // one entry without the copy
      copy_pattern_commit(source, target_period, target);
      first_break = copy_next_entry(target_period + 3, target_period, target, broken);
      copy_rule(source, target_period + 1, COPY_HELD, 1'b1);
      copy_rule(source, first_break, COPY_LOOSE, 1'b1);
      copy_rule(source, first_break + 8, COPY_FREE, 1'b1);
      copy_pattern_applied(target_period);
      wait_periods(20);
      copy_locked(12'hFFF, "the generator with a broken copy");
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'h00, "the generator with a broken copy");

      reset_period = u_source.period_next() + 3;
      u_source.fcmd_plan[reset_period] = `MT_FCMD_IN_LINK_RESET;
      first_break = copy_next_entry(reset_period, target_period, target, broken);
      copy_rule(~source, reset_period, COPY_LOOSE);
      copy_rule(source, reset_period, COPY_HELD, 1'b1);
      copy_rule(source, first_break, COPY_LOOSE, 1'b1);
      copy_rule(source, first_break + 8, COPY_FREE, 1'b1);
      copy_rule(~source, reset_period + 20, COPY_FREE);
      wait_periods(40);
      copy_locked(12'hFFF, "the generator with a broken copy after an input link reset");
      wait_periods(60);
      read_expect(`MT_REG_TAG_MISMATCH_COUNT, 8'h00, "the generator with a broken copy after an input link reset");
      pattern_read_status();
      copy_finish("lock_copy_pattern");
    endtask

    task run_lock_copy_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "lock_copy":         test_lock_copy();
        "lock_copy_pattern": test_lock_copy_pattern();
        default:             found = 1'b0;
      endcase
    endtask
