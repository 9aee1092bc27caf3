// Randomized soak tests of mt_conc, included inside mt_conc_tests

    // Soak state
    mt_tb_config soak_good;
    int          soak_modes [$];
    int          soak_threshold_share;
    longint      soak_planned_until;
    bit          soak_busy [longint];
    longint      soak_link_changed_at;
    int          soak_active_tag;
    bit          soak_links_clean;
    longint      soak_tag_wrong_since;
    int          soak_commits;
    int          soak_outcomes [$];
    int          soak_counts [string];
    // Links whose word of each pattern entry was written whole since power-up
    bit [11:0]   soak_pattern_loaded [`MT_PATTERN_DEPTH];

    typedef enum int {
      SOAK_APPLY,
      SOAK_CANCEL,
      SOAK_REARM,
      SOAK_BAD_TARGET,
      SOAK_BAD_CHECK,
      SOAK_JUMPED
    } soak_outcome_e;

    // Shuffled with the test's generator, so that both passes draw alike
    function void soak_shuffle(ref int items [$]);
      int j;
      int held;
      for (int i = items.size() - 1; i > 0; i--) begin
        j = rng.range(0, i);
        held = items[i];
        items[i] = items[j];
        items[j] = held;
      end
    endfunction

    function void soak_count(string what);
      if (soak_counts.exists(what)) soak_counts[what]++;
      else soak_counts[what] = 1;
    endfunction

    // Wrong tag offsets never divide by 8, so that a wrong offset mismatches
    // on nearly every crossing and the counter saturates within 300 crossings.
    function int soak_wrong_tag();
      int offset;
      do offset = rng.range(1, 15);
      while (offset % 4 == 0);
      return offset;
    endfunction

    function bit soak_random_link();
      foreach (u_source.link_state[j]) if (u_source.link_state[j] == LINK_DEAD_RANDOM) return 1'b1;
      return 1'b0;
    endfunction

    // A link that searches may lock for a while at an offset where payload
    // bits pass for headers, mostly at a low LOCK_N or on a repeating payload,
    // and then fail now and then or mismatch its tag. Any event that makes a
    // link search again leaves the lock flags and the tag mismatch count
    // unsure until every link has locked afresh (soak_reacquire).
    // A generated stream repeats its payload every 1 to 16 crossings, so a
    // link on the generator may keep a lock at a payload offset, or stay
    // unlocked beside a copy of its header, at any LOCK_N.
    function bit soak_locks_still();
      return soak_links_clean && !soak_random_link() && pattern_source_now == '0;
    endfunction

    // TAG_MISMATCH_COUNT is still when the locks are, and the active offset
    // is right, or has been wrong long enough to saturate
    function bit soak_tag_still();
      if (!soak_locks_still()) return 1'b0;
      return soak_active_tag == 0 || cycle - soak_tag_wrong_since > 300 * SLOT;
    endfunction

    function bit soak_periods_free(longint first, longint last);
      for (longint p = first - 1; p <= last + 1; p++) if (soak_busy.exists(p)) return 1'b0;
      return 1'b1;
    endfunction

    function void soak_take_periods(longint first, longint last);
      for (longint p = first; p <= last; p++) soak_busy[p] = 1'b1;
      if (last > soak_planned_until) soak_planned_until = last;
    endfunction

    // Register writes

    function bit soak_differs(mt_tb_config next, int address);
      bit [7:0] value;
      bit [7:0] used;
      bit [7:0] now;
      void'(next.reg_byte(address, value, used));
      void'(shadow.reg_byte(address, now, used));
      return value != now;
    endfunction

    // Only the bytes that differ from the shadow, in runs; gaps of up to three
    // equal bytes are written through
    task soak_write_changes(mt_tb_config next);
      int first [9] = '{`MT_REG_MODE, `MT_REG_FIELD_BASE, `MT_REG_GAIN_BASE, `MT_REG_THRESH_BASE,
                        `MT_REG_CONV_WEIGHT_BASE, `MT_REG_CONV_SHIFT_BASE, `MT_REG_DENSE_WEIGHT_BASE,
                        `MT_REG_DENSE_SCALE_BASE, `MT_REG_DENSE_SHIFT_BASE};
      int last  [9] = '{`MT_REG_TRAIN_WORD + 3, `MT_REG_REPORT_FIELD + 1, `MT_REG_GAIN_BASE + 2 * `MT_CELLS - 1,
                        `MT_REG_THRESH_BASE + 2 * `MT_CELLS - 1, `MT_REG_CONV_WEIGHT_BASE + `MT_CONV_WEIGHTS / 4 - 1,
                        `MT_REG_CONV_SHIFT_BASE + `MT_FILTERS - 1, `MT_REG_DENSE_WEIGHT_BASE + `MT_DENSE_WEIGHTS / 4 - 1,
                        `MT_REG_DENSE_SCALE_BASE + `MT_LATENTS - 1, `MT_REG_DENSE_SHIFT_BASE + `MT_LATENTS - 1};
      int run_first;
      int run_last;
      int bytes;
      bytes = 0;
      foreach (first[r]) begin
        run_first = -1;
        run_last  = -1;
        for (int address = first[r]; address <= last[r] + 1; address++) begin
          if (address <= last[r] && soak_differs(next, address)) begin
            if (run_first < 0) run_first = address;
            run_last = address;
          end else if (run_first >= 0 && (address > last[r] || address - run_last > 3)) begin
            write_block(next, run_first, run_last);
            bytes += run_last - run_first + 1;
            run_first = -1;
          end
        end
      end
      shadow.copy_from(next);
      soak_counts["bytes written"] = (soak_counts.exists("bytes written") ? soak_counts["bytes written"] : 0) + bytes;
    endtask

    // Configuration draws, each legal in the specification's ranges

    function int soak_pick_mode();
      foreach (soak_modes[i])
        if (soak_modes[i] == `MT_MODE_THRESHOLD && rng.chance(soak_threshold_share)) return `MT_MODE_THRESHOLD;
      return soak_modes[rng.range(0, soak_modes.size() - 1)];
    endfunction

    function void soak_draw_datapath(mt_tb_config next);
      int first;
      int count;
      if (rng.chance(30)) begin
        first = rng.range(0, `MT_CELLS - 1);
        count = rng.range(1, 8);
        for (int i = first; i < first + count && i < `MT_CELLS; i++)
          next.gain[i] = rng.chance(75) ? rng.range(700, 1400) : rng.range(0, 2047);
      end
      if (rng.chance(30)) begin
        first = rng.range(0, `MT_CELLS - 1);
        count = rng.range(1, 12);
        for (int i = first; i < first + count && i < `MT_CELLS; i++)
          next.threshold[i] = rng.chance(60) ? rng.range(0, 400) : rng.range(0, 4095);
      end
      if (rng.chance(25)) begin
        first = 4 * rng.range(0, `MT_CONV_WEIGHTS / 4 - 1);
        count = 4 * rng.range(1, 8);
        for (int w = first; w < first + count && w < `MT_CONV_WEIGHTS; w++) next.conv_weight[w] = rng.next() & 3;
      end
      if (rng.chance(15)) foreach (next.conv_shift[f]) next.conv_shift[f] = rng.chance(90) ? rng.range(0, 4) : rng.range(0, 15);
      if (rng.chance(25)) begin
        first = 4 * rng.range(0, `MT_DENSE_WEIGHTS / 4 - 1);
        count = 4 * rng.range(1, 16);
        for (int w = first; w < first + count && w < `MT_DENSE_WEIGHTS; w++) next.dense_weight[w] = rng.next() & 3;
      end
      if (rng.chance(10)) foreach (next.dense_scale[j]) next.dense_scale[j] = rng.range(0, 15);
      if (rng.chance(10))
        foreach (next.dense_shift[j]) next.dense_shift[j] = rng.chance(90) ? rng.range(2, 11) : rng.range(0, 15);
    endfunction

    // Fewest links that hold every enabled field where it starts
    function int soak_links_needed(mt_tb_config next);
      int end_bit;
      end_bit = 1;
      for (int k = 0; k < `MT_FIELDS; k++)
        if (next.field_enable[k] && next.field_start[k] + next.field_width(k) > end_bit)
          end_bit = next.field_start[k] + next.field_width(k);
      return (end_bit + 31) / 32;
    endfunction

    // A new legal configuration from the last valid one: a new mode and table
    // now and then, and small changes to the rest
    task soak_draw(mt_tb_config next);
      int mode;
      int bc_n;
      int most;
      next.copy_from(soak_good);
      if (rng.chance(45)) begin
        mode = soak_pick_mode();
        next.bc_n = fit_bc_n(rng.range(`MT_BC_N_MIN, `MT_BC_N_MAX));
        draw_any_table(next, mode, '0);
        soak_count($sformatf("table drawn in mode %0d", mode));
        // half the time new weights for a change of encoder topology
        if (sends_latents(mode) && sends_latents(soak_good.mode) &&
            is_topology_b(mode) != is_topology_b(soak_good.mode) && rng.chance(50)) begin
          draw_weights(next, mode);
          soak_count("weights drawn for a new encoder topology");
        end
      end
      if (sends_latents(next.mode) && rng.chance(25)) begin
        most = next.payload_cap / `MT_LATENTS;
        next.latent_width = rng.range(`MT_LW_MIN, (most < `MT_LW_MAX) ? most : `MT_LW_MAX);
      end else if (!sends_latents(next.mode) && rng.chance(15)) begin
        next.latent_width = rng.range(`MT_LW_MIN, `MT_LW_MAX);
      end
      // a new limit that the longest record still fits in P
      if (is_automatic(next.mode) && rng.chance(25)) begin
        most = (next.payload_cap - `MT_REC_EMPTY_W) / `MT_ECODE_W;
        next.auto_max_cells = rng.range(0, (most < `MT_CELLS) ? most : `MT_CELLS);
        soak_count("limits of cells drawn in modes 6 and 7");
      end
      if (next.mode == `MT_MODE_BEST_CHOICE && rng.chance(30)) begin
        most = next.payload_cap / `MT_BC_PAIR_W;
        next.bc_n = rng.range(`MT_BC_N_MIN, (most < `MT_BC_N_MAX) ? most : `MT_BC_N_MAX);
      end
      if (rng.chance(15)) next.out_links = rng.range(soak_links_needed(next), MAX_LINKS);
      if (rng.chance(25)) begin
        bc_n = next.bc_n;
        next.draw_link_settings(rng);
        if (next.mode == `MT_MODE_BEST_CHOICE) next.bc_n = bc_n;
      end
      if (rng.chance(30)) begin
        next.draw_frame_words(rng);
        if (rng.chance(15)) next.train_count = 0;
        else if (rng.chance(10)) next.train_count = rng.range(9, 40);
      end
      if (soak_good.tag_offset != 0) next.tag_offset = rng.chance(60) ? 0 : soak_good.tag_offset;
      else if (rng.chance(10)) next.tag_offset = soak_wrong_tag();
      soak_draw_datapath(next);
    endtask

    // One rule of the table check broken
    task soak_spoil(mt_tb_config bad);
      int kinds [$];
      int a;
      int b;
      case (rng.range(0, 11))
        0: bad.latent_width = rng.chance(50) ? rng.range(0, `MT_LW_MIN - 1) : rng.range(`MT_LW_MAX + 1, 15);
        1: bad.bc_n = rng.chance(50) ? 0 : rng.range(`MT_BC_N_MAX + 1, 31);
        2: bad.out_links = (rng.chance(50) || MAX_LINKS == 15) ? 0 : rng.range(MAX_LINKS + 1, 15);
        3: bad.lock_n = 0;
        4: bad.loss_n = rng.range(0, 1);
        // every mode code is provided, so a limit above 48 cells in mode 6 or 7
        5: begin
          bad.mode = rng.chance(50) ? `MT_MODE_AUTO : `MT_MODE_AUTO_B;
          bad.auto_max_cells = rng.range(`MT_CELLS + 1, (1 << `MT_AUTO_MAX_W) - 1);
        end
        6: bad.field_enable[`MT_FIELD_PAYLOAD] = 1'b0;
        7: begin
          for (int k = 0; k < `MT_FIELDS; k++) if (bad.field_enable[k]) kinds.insert(rng.range(0, kinds.size()), k);
          if (kinds.size() < 2) begin
            bad.field_enable[`MT_FIELD_PAYLOAD] = 1'b0;
          end else begin
            a = kinds[0];
            b = kinds[1];
            bad.field_start[a] = bad.field_start[b] + rng.range(0, bad.field_width(b) - 1);
          end
        end
        8: bad.field_start[`MT_FIELD_PAYLOAD] = 32 * bad.out_links - bad.payload_cap + rng.range(1, 8);
        9: begin
          bad.field_enable[`MT_FIELD_CRC] = 1'b1;
          bad.field_start[`MT_FIELD_CRC] = CRC_ALIGN * rng.range(0, 2 * bad.out_links - 1) + rng.range(1, CRC_ALIGN - 1);
        end
        10: begin
          bad.field_enable[`MT_FIELD_REPORT] = 1'b1;
          bad.field_start[`MT_FIELD_REPORT] = 32 * bad.out_links - REPORT_BITS + rng.range(1, REPORT_BITS - 1);
        end
        default: begin
          case (bad.mode)
            `MT_MODE_THRESHOLD: begin
              if (rng.chance(50)) bad.field_enable[`MT_FIELD_POINTER] = 1'b0;
              else bad.payload_cap = rng.range(1, `MT_REC_EMPTY_W - 1);
            end
            default: bad.payload_cap = bad.payload_width(bad.mode) - rng.range(1, 8);
          endcase
        end
      endcase
      soak_write_changes(bad);
    endtask

    // Strobe errors, fast commands and input links, planned a few crossings
    // ahead and left to happen while the test goes on. Planned periods keep a
    // free period on either side, so that off-phase runs from two draws never
    // join into the four slots of a relock.
    task soak_disturb(int reach = 20);
      longint first;
      int     count;
      int     phase;
      int     link;
      bit [7:0] codes [5] = '{`MT_FCMD_IDLE, `MT_FCMD_CROSSING_RESET, `MT_FCMD_ORBIT_RESET, `MT_FCMD_IN_LINK_RESET,
                              `MT_FCMD_OUT_LINK_RESET};
      bit [7:0] word;
      bit       valid;
      int       kind;
      kind = rng.range(0, 8);
      first = u_source.period_next() + 3 + rng.range(0, reach);
      case (kind)
        0: count = rng.range(1, 5);
        1: count = rng.range(1, 6);
        2: count = rng.range(1, 30);
        3: count = 3 * rng.range(1, 4);
        default: count = 1;
      endcase
      if (kind < 7 && !soak_periods_free(first, first + count - 1)) return;
      case (kind)
        0: begin
          for (int i = 0; i < count; i++) u_source.slot_plan[first+i] = SLOT_MISSING;
          soak_links_clean = 1'b0;
          soak_count("missing strobes");
        end
        1: begin
          // at most three in a row at one phase, or two phases taking turns
          phase = rng.range(1, 12);
          if (count > 3) begin
            for (int i = 0; i < count; i++) begin
              u_source.slot_plan[first+i] = SLOT_OFF_PHASE;
              u_source.extra_phase_plan[first+i] = (i % 2 == 0) ? phase : (phase % 12) + 1;
            end
          end else begin
            for (int i = 0; i < count; i++) begin
              u_source.slot_plan[first+i] = SLOT_OFF_PHASE;
              u_source.extra_phase_plan[first+i] = phase;
            end
          end
          soak_links_clean = 1'b0;
          soak_count("off-phase strobes");
        end
        2: begin
          phase = rng.range(1, 12);
          for (int i = 0; i < count; i++) begin
            u_source.slot_plan[first+i] = SLOT_DOUBLED;
            u_source.extra_phase_plan[first+i] = rng.chance(70) ? phase : rng.range(1, 12);
          end
          soak_count("doubled strobes");
        end
        3: begin
          for (int i = 0; i < count; i += 3) begin
            if (rng.chance(50)) begin
              word = codes[rng.range(0, 4)] ^ (8'h01 << rng.range(0, 7));
            end else begin
              do begin
                word = 8'(rng.next());
                valid = 1'b0;
                foreach (codes[c]) if (word == codes[c]) valid = 1'b1;
              end while (valid);
            end
            u_source.fcmd_plan[first+i] = word;
          end
          soak_count("invalid fast commands");
        end
        4: begin
          u_source.fcmd_plan[first] = `MT_FCMD_ORBIT_RESET;
          soak_count("orbit resets");
        end
        5: begin
          u_source.fcmd_plan[first] = `MT_FCMD_IN_LINK_RESET;
          soak_links_clean = 1'b0;
          soak_count("input link resets");
        end
        6: begin
          // a second reset inside the training frames restarts the count
          u_source.fcmd_plan[first] = `MT_FCMD_OUT_LINK_RESET;
          if (rng.chance(30) && soak_periods_free(first + 2, first + 6)) begin
            count = rng.range(2, 6);
            u_source.fcmd_plan[first+count] = `MT_FCMD_OUT_LINK_RESET;
            count++;
          end
          soak_count("output link resets");
        end
        default: begin
          link = rng.range(0, `MT_IN_LINKS - 1);
          if (u_source.link_state[link] != LINK_ALIVE || (kind == 8 && rng.chance(50))) begin
            foreach (u_source.link_state[j]) begin
              if (u_source.link_state[j] != LINK_ALIVE) begin
                if (rng.chance(50)) u_source.slip[j] = rng.range(0, 31);
                u_source.link_state[j] = LINK_ALIVE;
              end
            end
            soak_links_clean = 1'b0;
            soak_count("input links restored");
          end else begin
            u_source.link_state[link] = rng.chance(60) ? LINK_DEAD_ZERO : LINK_DEAD_RANDOM;
            soak_count("input links lost");
          end
          soak_link_changed_at = cycle;
          return;
        end
      endcase
      soak_take_periods(first, first + count - 1);
    endtask

    // Wait until every planned strobe error and fast command has passed
    task soak_wait_planned();
      wait_cycle(u_source.phase0_of(soak_planned_until + 2) + L + SLOT);
    endtask

    // Wait until the status registers and counters have settled: every link
    // has locked again or stays unlocked, and no counted event is under way
    task soak_wait_still();
      longint from;
      soak_wait_planned();
      from = soak_link_changed_at;
      if (cycle > from) from = cycle;
      wait_cycle(from + 24 * SLOT);
    endtask

    // Commits

    task soak_applied(mt_tb_config next, longint target_period);
      if (is_automatic(next.mode)) soak_count($sformatf("commits applied in mode %0d", next.mode));
      if (next.field_enable[`MT_FIELD_CRC]) soak_count("commits applied with the frame CRC");
      if (next.field_enable[`MT_FIELD_REPORT]) soak_count("commits applied with the upset report");
      if (next.tag_offset != 0 && soak_active_tag == 0) soak_tag_wrong_since = cycle;
      soak_active_tag = next.tag_offset;
      activate(u_source.phase0_of(target_period) + L, next);
    endtask

    // A shadow write presented inside the window of the target at window
    task soak_write_in_window(longint window);
      mt_tb_config later;
      longint      rise;
      int          address;
      int          index;
      bit [7:0]    value;
      bit [7:0]    used;
      rise = window + rng.range(8, 45) - 6;
      if (rise < cycle + 1500) return;
      later = new();
      later.copy_from(shadow);
      case (rng.range(0, 4))
        0: later.header = rng.next();
        1: later.idle_word = rng.next();
        2: later.train_word = rng.next();
        3: begin
          index = rng.range(0, `MT_CELLS - 1);
          later.gain[index] = rng.range(0, 2047);
        end
        default: begin
          index = rng.range(0, `MT_LATENTS - 1);
          later.dense_scale[index] = rng.range(0, 15);
        end
      endcase
      address = -1;
      for (int a = `MT_REG_MODE; a <= `MT_REG_DENSE_SHIFT_BASE + `MT_LATENTS - 1 && address < 0; a++)
        if (soak_differs(later, a)) address = a;
      if (address < 0) return;
      void'(later.reg_byte(address, value, used));
      write_reg(address, value, rise);
      // the other bytes of a word stay as they were
      later.copy_from(shadow);
      case (1'b1)
        address == `MT_REG_HEADER: later.header = value;
        address >= `MT_REG_IDLE_WORD && address < `MT_REG_IDLE_WORD + 4:
          later.idle_word[8*(address-`MT_REG_IDLE_WORD)+:8] = value;
        address >= `MT_REG_TRAIN_WORD && address < `MT_REG_TRAIN_WORD + 4:
          later.train_word[8*(address-`MT_REG_TRAIN_WORD)+:8] = value;
        address >= `MT_REG_GAIN_BASE && address < `MT_REG_GAIN_BASE + 2 * `MT_CELLS: begin
          index = (address - `MT_REG_GAIN_BASE) / 2;
          if (address % 2 == 0) later.gain[index] = (later.gain[index] & 16'h700) | value;
          else later.gain[index] = (later.gain[index] & 16'h0FF) | (int'(value & 8'h07) << 8);
        end
        default: later.dense_scale[address-`MT_REG_DENSE_SCALE_BASE] = value;
      endcase
      shadow.copy_from(later);
      soak_good.copy_from(later);
      soak_count("writes in a commit window");
    endtask

    function soak_outcome_e soak_next_outcome();
      int pick;
      if (soak_outcomes.size() > 0) return soak_outcome_e'(soak_outcomes.pop_front());
      pick = rng.range(0, 99);
      if (pick < 12) return SOAK_BAD_CHECK;
      if (pick < 20) return SOAK_BAD_TARGET;
      if (pick < 32) return SOAK_CANCEL;
      if (pick < 40) return SOAK_REARM;
      if (pick < 48) return SOAK_JUMPED;
      return SOAK_APPLY;
    endfunction

    // A new configuration written and then committed, cancelled, replaced or
    // rejected, with strobe errors, fast commands and link changes under it
    task soak_commit(bit force_apply = 1'b0);
      mt_tb_config   next;
      mt_tb_config   bad;
      longint        target_period;
      longint        second_period;
      longint        reset_period;
      int            target;
      soak_outcome_e outcome;
      next = new();
      soak_draw(next);
      outcome = force_apply ? SOAK_APPLY : soak_next_outcome();
      if (force_apply) begin
        next.tag_offset = 0;
        next.lock_n = rng.range(5, 7);
      end
      // events spread over the register writes as well
      repeat (rng.range(0, 3)) soak_disturb(150);
      soak_write_changes(next);
      soak_good.copy_from(next);
      soak_commits++;
      if (rng.chance(30)) soak_disturb();
      case (outcome)
        SOAK_BAD_CHECK: begin
          bad = new();
          bad.copy_from(next);
          soak_spoil(bad);
          read_regs(`MT_REG_CHECK_STATUS, 1);
          commit(rng.range(300, 450), target_period);
          if (rng.chance(50)) soak_disturb();
          wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
          soak_count("commits rejected by the check");
        end
        SOAK_BAD_TARGET: begin
          arm(rng.range(CROSSINGS, 4095));
          soak_count("commits rejected for the target");
        end
        SOAK_CANCEL: begin
          commit(rng.range(420, 500), target_period);
          if (rng.chance(50)) soak_disturb();
          write_reg(`MT_REG_COMMIT_CTRL, rng.chance(60) ? 8'h01 << `MT_COMMIT_CANCEL :
                                        (8'h01 << `MT_COMMIT_CANCEL) | (8'h01 << `MT_COMMIT_ARM));
          if (cycle + 2 * SLOT > u_source.phase0_of(target_period)) $fatal(1, "cancel landed after its target");
          wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
          soak_count("commits cancelled");
        end
        SOAK_REARM: begin
          commit(rng.range(600, 700), target_period);
          commit(rng.range(250, 500), second_period);
          if (cycle + 2 * SLOT > u_source.phase0_of(target_period)) $fatal(1, "second arm landed after the first target");
          if (rng.chance(50)) soak_disturb();
          wait_cycle(u_source.phase0_of((second_period > target_period) ? second_period : target_period) + L + SLOT);
          soak_applied(next, second_period);
          soak_count("commits replaced by a second arm");
        end
        SOAK_JUMPED: begin
          // A crossing reset before the counter reaches the target jumps over
          // it, so the commit fires when the count from 0 gets there
          do target = rng.range(300, 900);
          while ((target - u_source.crossing_next() + CROSSINGS) % CROSSINGS < 450);
          arm(target);
          reset_period = u_source.period_next() + 3;
          if (reset_period <= soak_planned_until + 1) reset_period = soak_planned_until + 2;
          if ((target - u_source.crossing_next() + CROSSINGS) % CROSSINGS <= reset_period - u_source.period_next() + 2)
            $fatal(1, "the counter reaches commit target %0d before the crossing reset", target);
          u_source.fcmd_plan[reset_period] = `MT_FCMD_CROSSING_RESET;
          soak_take_periods(reset_period, reset_period);
          target_period = reset_period + target;
          read_regs(`MT_REG_COMMIT_STATUS, 1);
          if (rng.chance(50)) soak_disturb();
          wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
          soak_link_changed_at = cycle;
          soak_applied(next, target_period);
          soak_count("commits delayed by a crossing reset");
        end
        default: begin
          commit(rng.range(350, 450), target_period);
          // an output link reset on the target, or on a crossing whose training reaches it
          if (rng.chance(30)) begin
            reset_period = target_period - rng.range(0, 3);
            if (soak_periods_free(reset_period, reset_period)) begin
              u_source.fcmd_plan[reset_period] = `MT_FCMD_OUT_LINK_RESET;
              soak_take_periods(reset_period, reset_period);
              soak_count("output link resets on or before a target");
            end
          end
          if (rng.chance(40)) soak_disturb();
          if (rng.chance(35)) soak_write_in_window(u_source.phase0_of(target_period));
          wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
          soak_applied(next, target_period);
          soak_count("commits applied");
        end
      endcase
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // Blocking events: no register write is under way while the slot phase
    // jumps, and commits are never armed across a change of crossing number

    // The strobe moves by 1 to 6 cycles either way and the block relocks. An
    // early relock passes one crossing number over, which the link source
    // does not follow, so a crossing reset then puts both in step again.
    task soak_relock();
      int     shift;
      longint at;
      soak_wait_planned();
      do shift = u_source.shift + (rng.chance(50) ? rng.range(1, 6) : -rng.range(1, 6));
      while (shift < -6 || shift > 6);
      at = u_source.period_next() + 2;
      u_source.shift_plan[at] = shift;
      soak_take_periods(at, at + 4);
      wait_periods(9);
      at = u_source.period_next() + 2;
      u_source.fcmd_plan[at] = `MT_FCMD_CROSSING_RESET;
      soak_take_periods(at, at);
      wait_periods(5);
      soak_link_changed_at = cycle;
      soak_links_clean = 1'b0;
      soak_count("relocks");
    endtask

    task soak_crossing_reset();
      longint at;
      soak_wait_planned();
      at = u_source.period_next() + 2 + rng.range(0, 10);
      u_source.fcmd_plan[at] = `MT_FCMD_CROSSING_RESET;
      soak_take_periods(at, at);
      wait_cycle(u_source.phase0_of(at + 2));
      soak_link_changed_at = cycle;
      soak_count("crossing resets");
    endtask

    // A reset of the block, now and then with a commit armed that it drops
    task soak_block_reset();
      longint release_at;
      longint target_period;
      if (rng.chance(50)) begin
        soak_write_changes(soak_good);
        commit(rng.range(500, 700), target_period);
        soak_count("armed commits dropped by a reset");
      end
      soak_wait_planned();
      release_at = u_source.phase0_of(u_source.period_next() + 8) - rng.range(0, 12);
      reset_block(release_at - rng.range(3, 60), release_at);
      shadow.set_reset();
      active.set_reset();
      soak_good.set_reset();
      soak_active_tag = 0;
      pattern_source_now = '0;
      pattern_length_now = `MT_RST_PATTERN_LENGTH;
      pattern_slip_now = `MT_RST_PATTERN_SLIP;
      pattern_header_now = `MT_RST_PATTERN_HEADER;
      u_source.fcmd_plan[u_source.period_next()+4] = `MT_FCMD_CROSSING_RESET;
      soak_take_periods(u_source.period_next() + 4, u_source.period_next() + 4);
      wait_periods(8);
      soak_link_changed_at = cycle;
      soak_links_clean = 1'b0;
      read_regs(`MT_REG_ID, 5);
      soak_count("block resets");
    endtask

    // Every link searches afresh under showers or random codes. At LOCK_N 5
    // or more no offset but the header's qualifies that many crossings in a
    // row, so every live link locks at its header and stays there.
    task soak_reacquire();
      longint at;
      if (soak_links_clean || active.lock_n < 5) return;
      soak_wait_planned();
      u_source.cells.kind = rng.chance(50) ? CELLS_SHOWER : CELLS_RANDOM;
      at = u_source.period_next() + 3;
      u_source.fcmd_plan[at] = `MT_FCMD_IN_LINK_RESET;
      soak_take_periods(at, at);
      wait_cycle(u_source.phase0_of(at + active.lock_n + 4));
      soak_link_changed_at = cycle;
      soak_links_clean = 1'b1;
      soak_count("input links locked afresh");
    endtask

    // Status registers and counters, each read only where the model can fix
    // its value, then some counters cleared and read again
    task soak_status();
      bit [7:0] clear;
      soak_reacquire();
      soak_wait_still();
      if (u_source.crossing_next() > 40 && u_source.crossing_next() < 3300) read_regs(`MT_REG_ORBIT_COUNT, 1);
      read_regs(`MT_REG_COMMIT_STATUS, 2);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 3);
      if (soak_tag_still()) read_regs(`MT_REG_TAG_MISMATCH_COUNT, 3);
      else read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);
      if (soak_locks_still()) read_regs(`MT_REG_LINK_LOCKED_LO, 2);
      read_regs(`MT_REG_TIME_STATUS, 1);
      if (rng.chance(50)) begin
        clear = 8'(rng.range(1, 63));
        if (!(soak_active_tag == 0 && soak_locks_still())) clear[`MT_CLEAR_TAG_MISMATCH] = 1'b0;
        write_reg(`MT_REG_COUNTER_CLEAR, clear | (rng.chance(30) ? 8'hC0 : 8'h00));
        read_regs(`MT_REG_STROBE_ERR_COUNT, 3);
        if (soak_tag_still() && soak_active_tag == 0) read_regs(`MT_REG_TAG_MISMATCH_COUNT, 1);
        soak_count("counter clears");
      end
      soak_count("status reads");
    endtask

    // Reads of the shadow and odd accesses, at any time
    task soak_config_reads();
      mt_i2c_request request;
      read_back(rng.range(1, 2));
      case (rng.range(0, 5))
        0: begin
          request = new(I2C_READ_CURRENT, 0, rng.range(1, 3));
          i2c(request);
        end
        1: begin
          request = new(I2C_PROBE, 0);
          i2c(request);
        end
        2: write_reg(rng.chance(50) ? `MT_REG_ID : 16'h7000 + rng.range(0, 255), 8'(rng.next()));
        3: read_regs(16'hFFFF, 2);
        default: read_regs(`MT_REG_ID, 5);
      endcase
      soak_count("configuration reads");
    endtask

    // Pattern generator

    function int soak_pattern_entries(int code);
      return 1 << code;
    endfunction

    // Crossings from the arm to the target of a pattern commit, enough for
    // the arm's own writes
    localparam int SOAK_PATTERN_AHEAD = 300;

    // Links that have entries 0 to count - 1 in the memory
    function bit [11:0] soak_pattern_ready(int count);
      bit [11:0] links;
      links = 12'hFFF;
      for (int e = 0; e < count; e++) links &= soak_pattern_loaded[e];
      return links;
    endfunction

    // Whole words of the entries that the links lack, while the generator
    // does not own the memory. pattern_load writes every link between the
    // lowest and the highest of a set.
    task soak_pattern_fill(bit [11:0] links, int count);
      bit [11:0] span;
      int low;
      int high;
      low = 0;
      while (!links[low]) low++;
      high = 11;
      while (!links[high]) high--;
      span = '0;
      for (int j = low; j <= high; j++) span[j] = 1'b1;
      for (int e = 0; e < count; e++) begin
        if ((soak_pattern_loaded[e] & links) == links) continue;
        pattern_load(e, e, links);
        soak_pattern_loaded[e] |= span;
      end
      if (rng.chance(30)) pattern_read_back(0, 0, links);
    endtask

    // The pattern commits apply the whole shadow, as soak_applied does
    function void soak_pattern_settled();
      soak_good.lock_n = shadow.lock_n;
      soak_good.link_enable = shadow.link_enable;
      if (shadow.tag_offset != 0 && soak_active_tag == 0) soak_tag_wrong_since = cycle;
      soak_active_tag = shadow.tag_offset;
      soak_link_changed_at = cycle;
      soak_links_clean = 1'b0;
    endfunction

    task soak_pattern_off();
      soak_write_changes(soak_good);
      pattern_commit('0, pattern_length_now, pattern_slip_now, pattern_header_now, -1, -1, SOAK_PATTERN_AHEAD);
      soak_pattern_settled();
      soak_count("generator commits with every link on the deserializer");
    endtask

    // A few neighbouring links and short patterns mostly, since every word
    // is written over I2C. Links join the generator while it does not own the
    // memory as in pattern_switch_on, disabled over the crossing whose words
    // no slot staged from the memory, because the model leaves those words
    // open. Links that join while it owns the memory need every entry of the
    // old and the new length, since the old settings stage the crossing after
    // the commit.
    task soak_pattern();
      bit [11:0] links;
      bit [11:0] ready;
      int        code;
      int        slip;
      int        header;
      int        count;
      int        width;
      int        low;
      bit [11:0] enable;
      soak_wait_planned();
      if (pattern_source_now != '0 && rng.chance(35)) begin
        soak_pattern_off();
        return;
      end
      width = rng.chance(10) ? `MT_IN_LINKS : rng.range(1, 3);
      if (width == `MT_IN_LINKS) code = rng.range(0, 1);
      else code = rng.chance(75) ? rng.range(0, 2) : rng.range(3, `MT_PATTERN_LENGTH_MAX);
      slip = rng.chance(20) ? 0 : (rng.chance(20) ? 31 : rng.range(1, 30));
      header = rng.chance(75) ? 1 : 0;
      count = soak_pattern_entries(code);
      if (pattern_source_now == '0) begin
        low = rng.range(0, `MT_IN_LINKS - width);
        links = '0;
        for (int j = low; j < low + width; j++) links[j] = 1'b1;
        soak_pattern_fill(links, count);
        soak_write_changes(soak_good);
        enable = shadow.link_enable;
        pattern_commit(links, code, slip, header, 5, enable & ~links, SOAK_PATTERN_AHEAD);
        pattern_commit(links, code, slip, header, -1, enable, SOAK_PATTERN_AHEAD);
        soak_count("generator commits that switch links on");
      end else begin
        if (soak_pattern_entries(pattern_length_now) > count) count = soak_pattern_entries(pattern_length_now);
        ready = soak_pattern_ready(count);
        links = pattern_source_now;
        if (rng.chance(50)) links |= pattern_links(1, 3) & ready;
        if (rng.chance(30) && $countones(links) > 1) links[rng.range(0, 11)] = 1'b0;
        if (links == '0 || (links & ~ready) != '0) links = pattern_source_now;
        if ((pattern_source_now & ~ready) != '0) code = pattern_length_now;
        soak_write_changes(soak_good);
        pattern_commit(links, code, slip, header, -1, -1, SOAK_PATTERN_AHEAD);
        soak_count("generator commits under replay");
      end
      soak_pattern_settled();
      soak_count($sformatf("generator commits at length code %0d", code));
      wait_periods(rng.range(5, 30));
      pattern_read_status();
    endtask

    // Snapshot runs

    // A control write placed at phase 4 of a token, away from the ends of
    // the entries of both sources (phases 7 and 10), where the model does not
    // decide whether a manual trigger is taken
    task soak_snapshot_control(bit [7:0] control);
      longint at;
      at = u_source.phase0_of(u_source.period_next() + 130) + 4;
      write_reg(`MT_REG_SNAPSHOT_CTRL, control, at - 6);
    endtask

    // Arm, a few events, a stop, then the status and entries read back. The
    // status is read only after the stop and the window only after the run
    // has ended, because the model does not fix a status register read close
    // to an entry's end, nor a window read whose row meets the end of a run.
    task soak_snapshot();
      bit        source;
      bit [6:0]  kinds;
      bit [6:0]  visible;
      int        post;
      int        crossing;
      bit [7:0]  control;
      bit [7:0]  settings [$];
      int        first;
      soak_wait_planned();
      source = rng.chance(50);
      visible = source ? 7'h7D : 7'h03;
      kinds = '0;
      for (int kind = 0; kind < `MT_SNAPSHOT_TRIGGER_W; kind++) if (visible[kind] && rng.chance(30)) kinds[kind] = 1'b1;
      if (rng.chance(10)) kinds |= 7'h01 << (source ? `MT_TRIGGER_LINK : rng.range(`MT_TRIGGER_FLAG_FIRST, 6));
      post = rng.chance(25) ? 0 : (rng.chance(25) ? 15 : rng.range(1, 14));
      crossing = crossing_ahead(rng.range(130, 200));
      control = 8'h01 << `MT_SNAPSHOT_ARM;
      if (rng.chance(25)) control[`MT_SNAPSHOT_TRIGGER] = 1'b1;
      settings = '{8'(source), 8'(kinds), 8'(post), 8'(crossing), 8'(crossing >> 8)};
      write_bytes(`MT_REG_SNAPSHOT_SOURCE, settings);
      soak_snapshot_control(control);
      snapshot_runs++;
      if (rng.chance(60)) soak_disturb();
      if (rng.chance(30)) soak_cells();
      wait_periods(rng.range(5, 60));
      if (rng.chance(30)) soak_snapshot_control(8'h01 << `MT_SNAPSHOT_TRIGGER);
      if (rng.chance(40)) wait_periods(rng.range(10, 40));
      write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h01 << `MT_SNAPSHOT_STOP);
      wait_periods(2);
      snapshot_status();
      first = rng.range(0, 15);
      snapshot_entries(first, rng.range(1, 3), 1'b0);
      if (rng.chance(40)) snapshot_entries(first, 1, 1'b1, source ? MAX_LINKS : `MT_IN_LINKS);
      soak_count($sformatf("snapshot runs of source %0d", source));
    endtask

    function void soak_cells();
      cell_kind_e kinds [6] = '{CELLS_SHOWER, CELLS_RANDOM, CELLS_SHOWER, CELLS_PEDESTAL, CELLS_MAX, CELLS_ZERO};
      u_source.cells.kind = kinds[rng.range(0, 5)];
    endfunction

    task soak_bring_up(int mode);
      mt_tb_config next;
      power_up();
      read_regs(`MT_REG_ID, 5);
      soak_good = new();
      next = new();
      next.draw_link_settings(rng);
      next.draw_frame_words(rng);
      foreach (next.conv_weight[w]) next.conv_weight[w] = rng.next() & 3;
      foreach (next.conv_shift[f]) next.conv_shift[f] = rng.range(0, 4);
      // a quarter of the dense weights and a third of the thresholds; the
      // commits of the run change more of them, a slice at a time
      for (int w = 0; w < `MT_DENSE_WEIGHTS / 4; w++) next.dense_weight[rng.range(0, `MT_DENSE_WEIGHTS - 1)] = rng.next() & 3;
      foreach (next.dense_scale[j]) next.dense_scale[j] = rng.range(1, 15);
      foreach (next.dense_shift[j]) next.dense_shift[j] = rng.range(2, 11);
      for (int i = 0; i < `MT_CELLS / 3; i++) next.threshold[rng.range(0, `MT_CELLS - 1)] = rng.range(0, 500);
      next.bc_n = fit_bc_n(rng.range(`MT_BC_N_MIN, `MT_BC_N_MAX));
      if (is_topology_b(mode)) draw_weights(next, mode);
      draw_any_table(next, mode, '0);
      next.tag_offset = 0;
      soak_write_changes(next);
      soak_good.copy_from(next);
      commit_and_wait();
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    // Links back, the right tag offset, every link locked afresh, every event
    // passed and the orbit counter away from its change, so that end_run
    // reads fixed values
    task soak_finish();
      foreach (u_source.link_state[j]) begin
        if (u_source.link_state[j] != LINK_ALIVE) soak_links_clean = 1'b0;
        u_source.link_state[j] = LINK_ALIVE;
      end
      soak_link_changed_at = cycle;
      if (pattern_source_now != '0) soak_pattern_off();
      if (soak_good.tag_offset != 0 || soak_active_tag != 0 || active.lock_n < 5) soak_commit(1'b1);
      // the commit's own events may have lost a link again
      foreach (u_source.link_state[j]) begin
        if (u_source.link_state[j] != LINK_ALIVE) soak_links_clean = 1'b0;
        u_source.link_state[j] = LINK_ALIVE;
      end
      soak_reacquire();
      soak_wait_still();
      while (u_source.crossing_next() < 40 || u_source.crossing_next() > 2800) wait_periods(20);
    endtask

    // Rounds of shuffled actions until the run has taken its crossings. Every
    // round holds commits, disturbances, a strobe shift or crossing reset,
    // reads of the status and of the shadow, and now and then a block reset.
    task run_soak(int crossings, int threshold_share);
      int     actions [$];
      int     first_mode;
      longint start;
      int     round;
      soak_threshold_share = threshold_share;
      soak_planned_until = 0;
      soak_link_changed_at = 0;
      soak_active_tag = 0;
      soak_links_clean = 1'b1;
      soak_tag_wrong_since = 0;
      soak_commits = 0;
      foreach (soak_pattern_loaded[e]) soak_pattern_loaded[e] = '0;
      usable_modes(soak_modes, '0);
      soak_outcomes = '{SOAK_APPLY, SOAK_CANCEL, SOAK_BAD_CHECK, SOAK_REARM, SOAK_BAD_TARGET, SOAK_JUMPED};
      soak_shuffle(soak_outcomes);
      first_mode = soak_pick_mode();
      soak_bring_up(first_mode);
      soak_links_clean = 1'b0;
      start = u_source.period_next();
      round = 0;
      while (u_source.period_next() - start < crossings) begin
        actions = '{0, 0, 0, 1, 1, 2, 3, 4};
        if (rng.chance(40)) actions.push_back(5);
        if (rng.chance(30)) actions.push_back(6);
        if (rng.chance(40)) actions.push_back(7);
        soak_shuffle(actions);
        foreach (actions[i]) begin
          if (rng.chance(30)) soak_cells();
          case (actions[i])
            0: soak_commit();
            1: begin
              soak_disturb();
              if (rng.chance(50)) soak_disturb();
              wait_periods(rng.range(5, 40));
            end
            2: if (rng.chance(50)) soak_relock(); else soak_crossing_reset();
            3: soak_status();
            4: soak_config_reads();
            5: soak_block_reset();
            6: soak_pattern();
            default: soak_snapshot();
          endcase
        end
        round++;
      end
      soak_finish();
      $display("soak: %0d crossings after bring-up in %0d rounds, %0d commits, first mode %0d",
               u_source.period_next() - start, round, soak_commits, first_mode);
      foreach (soak_counts[what]) $display("soak: %0d %s", soak_counts[what], what);
    endtask

    task test_soak();
      run_soak(12000, 0);
    endtask

    // The same mix with the threshold-sum mode drawn for most tables
    task test_soak_threshold();
      run_soak(12000, 60);
    endtask

    task run_soak_test(string name);
      case (name)
        "soak":           test_soak();
        "soak_threshold": test_soak_threshold();
        default:          $fatal(1, "unknown test %s", name);
      endcase
    endtask
