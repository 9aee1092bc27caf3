// Upset report tests, included inside mt_conc_tests

    int report_planned = 0;

    // A cell of the region, drawn
    function int report_cell(int region);
      int cells[$];
      for (int index = 0; index < REPORT_DRAWN_CELLS; index++)
        if (REPORT_CELL_REGION[index] == region) cells.push_back(index);
      return cells[rng.range(0, cells.size() - 1)];
    endfunction

    // Whether the cell is already flipped in the cycle before or after its
    // flip for a mismatch in cycle `at`
    function bit report_cell_near(int flipped, longint at);
      longint flip_at;
      flip_at = report_first_flop(flipped) ? at - 1 : at;
      for (longint near = flip_at - 1; near <= flip_at + 1; near++)
        if (report_flip_plan.exists(near))
          foreach (report_flip_plan[near][i]) if (report_flip_plan[near][i] == flipped) return 1'b1;
      return 1'b0;
    endfunction

    // One mismatch cycle of the region, reported unless it is a chain's in
    // the settle window, the first two cycles after reset
    function void plan_report_cycle(longint at, int region, bit chain);
      bit [`MT_REPORT_W-1:0] regions;
      if (chain) begin
        if (report_chain_plan.exists(at)) $fatal(1, "two chain mismatches planned in cycle %0d", at);
        report_chain_plan[at] = 1'b1;
        if (at >= report_release_at && at < report_release_at + 2 + `MT_RESET_SETTLE) return;
      end else begin
        regions = report_record_plan.exists(at) ? report_record_plan[at] : '0;
        regions[region] = 1'b1;
        report_record_plan[at] = regions;
      end
      regions = report_upset_plan.exists(at) ? report_upset_plan[at] : '0;
      if (regions[region]) $fatal(1, "two mismatches of region %0d planned in cycle %0d", region, at);
      regions[region] = 1'b1;
      report_upset_plan[at] = regions;
    endfunction

    // A mismatch of the region in cycle `at`. A drawn cell is drawn again
    // when it is already flipped in the cycle before or after, since the cell
    // checkers expect every mismatch to be gone after the next edge. A first
    // settle flop's mismatch lasts into the next cycle.
    function void plan_report_upset(longint at, int region, int flipped = -1);
      if (flipped < 0)
        do flipped = report_cell(region); while (report_cell_near(flipped, at));
      plan_report_cycle(at, region, report_chain_flop(flipped));
      if (flipped == REPORT_SETTLE_FIRST) plan_report_cycle(at + 1, region, 1'b0);
      report_flip_plan[report_first_flop(flipped) ? at - 1 : at].push_back(flipped);
      report_planned++;
    endfunction

    // Strobe cycle of the frame of a period
    function longint report_frame_at(longint period);
      return u_source.phase0_of(period) + L;
    endfunction

    // Training frames from the output link reset on a period
    function void plan_report_training(longint period, int count);
      u_source.fcmd_plan[period] = `MT_FCMD_OUT_LINK_RESET;
      for (int k = 0; k < count; k++) report_training[report_frame_at(period + k)] = 1'b1;
    endfunction

    // Counts that the plan gives: cycles with a configuration mismatch, and
    // cycles with a mismatch of any other region, in cycles from to to
    function void report_counts(longint from, longint to, output int config_count, output int control_count);
      config_count  = 0;
      control_count = 0;
      foreach (report_upset_plan[at]) begin
        if (at < from || at > to) continue;
        if (report_upset_plan[at][`MT_REPORT_CONFIG]) config_count++;
        if (report_upset_plan[at][`MT_REPORT_CONTROL:`MT_REPORT_TIME] != 0) control_count++;
      end
    endfunction

    task report_read_counts(longint from, longint to, string what);
      int config_count;
      int control_count;
      report_counts(from, to, config_count, control_count);
      read_expect(`MT_REG_UPSET_CONFIG_COUNT, 8'(config_count), {what, ", UPSET_CONFIG_COUNT"});
      read_expect(`MT_REG_UPSET_CONTROL_COUNT, 8'(control_count), {what, ", UPSET_CONTROL_COUNT"});
    endtask

    // A CRC table in a mode that fits the build, with the report field unless
    // told otherwise, and TRAIN_COUNT 2 to 6
    function void report_table(mt_tb_config next, bit report = 1'b1);
      bit [`MT_FIELDS-1:0] keep;
      keep = FIELD_TAG | (report ? FIELD_REPORT : '0);
      crc_any_table(next, rng.range(crc_least_links(keep), MAX_LINKS), -1, keep);
      if (!report) next.field_enable[`MT_FIELD_REPORT] = 1'b0;
      next.train_count = rng.range(2, 6);
    endfunction

    task report_bring_up(bit report = 1'b1);
      mt_tb_config next;
      bring_up(FIELD_TAG);
      next = new();
      next.copy_from(shadow);
      write_thresholds(next);
      report_table(next, report);
      crc_weights(next);
      crc_commit(next);
      crc_cells();
      report_check_on = 1'b1;
      wait_periods(20);
    endtask

    // The report entry, and where MAX_LINKS allows a fifth link the CRC
    // entry, written to the reset table right after reset. The commit is
    // armed for crossing 0 before the first strobe, so the first data frame
    // after reset already carries the field.
    task report_power_up_armed(int late_chain = -1, bit settle_flips = 1'b0);
      longint      release_at;
      mt_tb_config next;
      int          free_from;
      release_at = rng.range(6, 24);
      reset_to = release_at;
      report_release_at = release_at;
      if (settle_flips) plan_settle_flips(release_at);
      u_source.plan_reset(0, release_at);
      tb_log.stim($sformatf("reset 0 %0d", release_at));
      if (late_chain >= 0) late_chain_plan[release_at] = late_chain;
      u_source.fcmd_plan[3] = `MT_FCMD_CROSSING_RESET;
      wait_cycle(release_at);
      rst_n = 1'b1;
      wait_periods(2);

      next = new();
      free_from = next.field_end(`MT_FIELD_PAYLOAD);
      if (MAX_LINKS > next.out_links) begin
        next.out_links = next.out_links + 1;
        next.field_enable[`MT_FIELD_CRC] = 1'b1;
        next.field_start[`MT_FIELD_CRC] = `MT_LINK_W * (next.out_links - 1) + CRC_ALIGN * rng.range(0, 1);
        write_block(next, `MT_REG_OUT_LINKS, `MT_REG_OUT_LINKS);
        write_block(next, `MT_REG_CRC_FIELD, `MT_REG_CRC_FIELD + 1);
      end
      next.field_enable[`MT_FIELD_REPORT] = 1'b1;
      do
        next.field_start[`MT_FIELD_REPORT] = rng.range(free_from, `MT_LINK_W * next.out_links - REPORT_BITS);
      while (next.check_status(MAX_LINKS) != 8'h00);
      write_block(next, `MT_REG_REPORT_FIELD, `MT_REG_REPORT_FIELD + 1);
      shadow.copy_from(next);
      arm(0);
      u_source.start(cycle + rng.range(2, 30));
      activate(report_frame_at(1), shadow);
      report_check_on = 1'b1;
      wait_periods(3);
      u_source.cells.kind = CELLS_SHOWER;
    endtask

    // Chain flips around the release of rst_n in cycle release_at, whose
    // first cycle after reset is release_at + 2. A chain mismatch in that
    // cycle falls in the settle window and is dropped. A first chain flop
    // flipped in the window's second cycle shows just after it and counts.
    // The chain checker allows no mismatch in two cycles running, so the
    // window's second cycle is left to a later release.
    function void plan_settle_flips(longint release_at);
      plan_report_upset(release_at + 2, `MT_REPORT_TIME, REPORT_CHAIN_SYNC);
      plan_report_upset(release_at + 4, `MT_REPORT_TIME, REPORT_OTHER_FIRST_FLOP);
    endfunction

    function void report_require(string what, int count, int least);
      if (WITH_DUT == 0) return;
      $display("%s: %0d", what, count);
      if (count < least) tb_log.error($sformatf("%s: %0d, fewer than %0d", what, count, least));
    endfunction

    // The monitor judges a frame CRC_LAG cycles after it left, so the counts
    // are read only after that wait.
    task report_finish(int least_set);
      crc_settle();
      if (WITH_DUT != 0 && report_flips_done != report_planned)
        tb_log.error($sformatf("%0d report upsets made, %0d planned", report_flips_done, report_planned));
      report_require("upset report: data frames judged", report_frames, 1);
      report_require("upset report: data frames with a region set", report_frames_set, least_set);
      if (WITH_DUT != 0)
        $display("upset report: frames with bit 0 to 3 set: %0d %0d %0d %0d", report_region_frames[0],
                 report_region_frames[1], report_region_frames[2], report_region_frames[3]);
    endtask

    // Tests

    // One flip of each region seven and eight cycles before a frame's strobe,
    // which that frame reports, and six cycles before, which the next one
    // reports. Each flip has a frame of its own with two quiet frames around.
    task test_report_capture_edges();
      int     offsets[3] = '{-8, -7, -6};
      int     order[$];
      longint period;
      longint start;
      report_bring_up();
      start = cycle;
      for (int region = 0; region < `MT_REPORT_W; region++)
        foreach (offsets[k]) order.insert(rng.range(0, order.size()), region * 3 + k);
      period = u_source.period_next() + 4;
      foreach (order[i]) begin
        plan_report_upset(report_frame_at(period) + offsets[order[i] % 3], order[i] / 3);
        period += rng.range(3, 5);
      end
      wait_cycle(report_frame_at(period) + 2 * SLOT);
      report_read_counts(start, cycle, "after the flips around the capture");
      report_finish(12);
    endtask

    // Two regions in one window in different cycles, two in one cycle, all
    // four in one cycle, and one region twice in a window
    task test_report_two_regions();
      longint period;
      longint frame_at;
      longint first;
      longint second;
      int     regions[$];
      int     region;
      report_bring_up();
      period = u_source.period_next() + 4;
      repeat (4) begin
        regions = '{0, 1, 2, 3};
        soak_shuffle(regions);
        frame_at = report_frame_at(period);
        first = frame_at - 7 - rng.range(0, SLOT - 1);
        do second = frame_at - 7 - rng.range(0, SLOT - 1); while (second == first);
        plan_report_upset(first, regions[0]);
        plan_report_upset(second, regions[1]);

        frame_at = report_frame_at(period + 3);
        first = frame_at - 7 - rng.range(0, SLOT - 1);
        plan_report_upset(first, regions[2]);
        plan_report_upset(first, regions[3]);

        frame_at = report_frame_at(period + 6);
        first = frame_at - 7 - rng.range(0, SLOT - 1);
        foreach (regions[i]) plan_report_upset(first, regions[i]);

        frame_at = report_frame_at(period + 9);
        region = rng.range(0, `MT_REPORT_W - 1);
        first = frame_at - 7 - rng.range(0, SLOT - 1);
        do second = frame_at - 7 - rng.range(0, SLOT - 1); while (second == first);
        plan_report_upset(first, region);
        plan_report_upset(second, region);
        period += 12;
      end
      wait_cycle(report_frame_at(period) + 2 * SLOT);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);
      report_finish(16);
    endtask

    // Flips in the windows of training frames go to the first data frame
    // after them, together with that frame's own
    task test_report_training();
      longint reset_period;
      longint data_period;
      int     count;
      int     regions[$];
      report_bring_up();
      count = active.train_count;
      repeat (3) begin
        regions = '{0, 1, 2, 3};
        soak_shuffle(regions);
        reset_period = u_source.period_next() + 4;
        data_period = reset_period + count;
        plan_report_training(reset_period, count);
        plan_report_upset(report_frame_at(reset_period) - 7 - rng.range(0, SLOT - 1), regions[0]);
        plan_report_upset(report_frame_at(data_period - 1) - 7 - rng.range(0, SLOT - 1), regions[1]);
        plan_report_upset(report_frame_at(data_period) - 7, regions[2]);
        plan_report_upset(report_frame_at(reset_period - 1) - 7, regions[3]);
        wait_cycle(report_frame_at(data_period + 2));
        wait_periods(rng.range(5, 10));
      end
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);
      report_finish(6);
    endtask

    // With the field disabled every frame is as without the flips, and the
    // counters count them. A commit then enables the field. The last cycle of
    // the window of the frame before its target goes to that frame, which has
    // the field disabled, and the next cycle to the first frame with the field.
    task test_report_disabled();
      mt_tb_config next;
      longint      period;
      longint      start;
      longint      target_period;
      longint      switch_at;
      int          regions[$];
      report_bring_up(1'b0);
      start = cycle;
      period = u_source.period_next() + 4;
      for (int region = 0; region < `MT_REPORT_W; region++)
        repeat (2) begin
          plan_report_upset(report_frame_at(period) - 7 - rng.range(0, SLOT - 1), region);
          period += rng.range(1, 3);
        end
      wait_cycle(report_frame_at(period) + SLOT);
      report_read_counts(start, cycle, "with the report field disabled");

      next = new();
      next.copy_from(shadow);
      report_table(next);
      crc_weights(next);
      write_settings(next);
      shadow.copy_from(next);
      commit(300, target_period);
      switch_at = report_frame_at(target_period);
      regions = '{0, 1, 2, 3};
      soak_shuffle(regions);
      plan_report_upset(switch_at - SLOT - 7, regions[0]);
      plan_report_upset(switch_at - SLOT - 6, regions[1]);
      plan_report_upset(switch_at - 7 + SLOT, regions[2]);
      wait_cycle(switch_at + 3 * SLOT);
      activate(switch_at, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
      wait_periods(10);
      report_read_counts(start, cycle, "after the field was enabled");
      report_finish(2);
    endtask

    // One synchronizer chain a cycle late at the release of the power-up
    // reset and of a later one: nothing in the report and no count
    task test_report_sync_late();
      mt_tb_config next;
      longint      release_at;
      longint      start;
      report_power_up_armed(rng.range(0, 2));
      wait_periods(20);
      read_expect(`MT_REG_UPSET_CONTROL_COUNT, 8'h00, "after a late chain at power-up");
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);

      release_at = u_source.phase0_of(u_source.period_next() + 10) + rng.range(0, SLOT - 1);
      late_chain_plan[release_at] = rng.range(0, 2);
      reset_block(release_at - rng.range(3, 40), release_at);
      shadow.set_reset();
      active.set_reset();
      wait_periods(30);
      read_expect(`MT_REG_UPSET_CONTROL_COUNT, 8'h00, "after a late chain at a reset");

      // the field and the count still work after it
      next = new();
      next.copy_from(shadow);
      report_table(next);
      crc_commit(next);
      start = cycle;
      plan_report_upset(report_frame_at(u_source.period_next() + 4) - 7, `MT_REPORT_TIME);
      wait_periods(10);
      report_read_counts(start, cycle, "after a flip of the time base");
      if (WITH_DUT != 0 && late_chains_done != 2)
        tb_log.error($sformatf("%0d late chains made, 2 planned", late_chains_done));
      report_finish(1);
      report_require("upset report: first data frames after a reset judged", report_first_frames_judged, 1);
    endtask

    // The first frames after the power-up reset, from a random start state,
    // report nothing. Flips just before a later reset are cleared by it.
    task test_report_reset_start();
      mt_tb_config next;
      longint      release_at;
      longint      period;
      report_power_up_armed();
      wait_periods(40);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);
      read_regs(`MT_REG_COMMIT_STATUS, 1);

      // Both flips are lost: the first one's frame never leaves, and the
      // second one falls in the next window
      period = u_source.period_next() + 4;
      plan_report_upset(report_frame_at(period) - 7, rng.range(0, `MT_REPORT_W - 1));
      plan_report_upset(report_frame_at(period) - 6, rng.range(0, `MT_REPORT_W - 1));
      release_at = report_frame_at(period) - 4 + rng.range(3, 40);
      reset_block(report_frame_at(period) - 4, release_at);
      shadow.set_reset();
      active.set_reset();
      wait_periods(20);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);

      next = new();
      next.copy_from(shadow);
      report_table(next);
      crc_commit(next);
      period = u_source.period_next() + 3;
      for (int region = 0; region < `MT_REPORT_W; region++)
        plan_report_upset(report_frame_at(period + 2 * region) - 7 - rng.range(0, SLOT - 1), region);
      wait_periods(20);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);
      report_finish(4);
      report_require("upset report: first data frames after a reset judged", report_first_frames_judged, 1);
    endtask

    // Counts of single and joint flips, checked against the plan and the
    // model, then cleared one at a time
    task test_report_counts();
      longint start;
      longint at;
      int     regions[$];
      int     count;
      report_bring_up();
      start = cycle;
      at = cycle + 2 * SLOT;
      repeat (24) begin
        count = rng.range(1, `MT_REPORT_W);
        regions = '{0, 1, 2, 3};
        soak_shuffle(regions);
        for (int k = 0; k < count; k++) plan_report_upset(at, regions[k]);
        at += rng.range(1, 2 * SLOT);
      end
      wait_cycle(at + SLOT);
      report_read_counts(start, cycle, "after single and joint flips");

      write_reg(`MT_REG_COUNTER_CLEAR, 8'h01 << `MT_CLEAR_UPSET_CONFIG);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);
      write_reg(`MT_REG_COUNTER_CLEAR, 8'h01 << `MT_CLEAR_UPSET_CONTROL);
      read_regs(`MT_REG_UPSET_CONFIG_COUNT, 2);

      start = cycle;
      at = cycle + 2 * SLOT;
      for (int region = 0; region < `MT_REPORT_W; region++) begin
        plan_report_upset(at, region);
        at += rng.range(1, 2 * SLOT);
      end
      wait_cycle(at + SLOT);
      report_read_counts(start, cycle, "after the clears");
      report_finish(8);
    endtask

    // A reset released in a random cycle of a later slot, with flips
    // planned around the release
    task settle_reset(int flipped, int offset, int other_flipped, int other_offset);
      longint release_at;
      release_at = u_source.phase0_of(u_source.period_next() + 10) + rng.range(0, SLOT - 1);
      report_release_at = release_at;
      plan_report_upset(release_at + 2 + offset, `MT_REPORT_TIME, flipped);
      if (other_flipped >= 0)
        plan_report_upset(release_at + 2 + other_offset, `MT_REPORT_TIME, other_flipped);
      reset_block(release_at - rng.range(3, 40), release_at);
      shadow.set_reset();
      active.set_reset();
      wait_periods(30);
      report_read_counts(release_at, cycle, $sformatf("after the flips around the release at %0d", release_at));
    endtask

    // Synchronizer flips around three releases. At power-up a chain mismatch
    // falls in the settle window and one just after it, and later a first
    // settle flop straddles the end of a frame's window and a chain flop is
    // flipped on its own. At the second release a first chain flop flipped in
    // the window's first cycle shows in its second and is dropped, and a first
    // settle flop after the window counts twice. At the third a first settle
    // flop flipped in the window's first cycle counts twice.
    task test_report_settle_window();
      longint period;
      report_power_up_armed(-1, 1'b1);
      wait_periods(20);
      report_read_counts(0, cycle, "after the flips around the power-up release");

      period = u_source.period_next() + 4;
      plan_report_upset(report_frame_at(period) - 7, `MT_REPORT_TIME, REPORT_SETTLE_FIRST);
      plan_report_upset(report_frame_at(period + 3) - 7 - rng.range(0, SLOT - 1), `MT_REPORT_TIME, REPORT_CHAIN_SYNC);
      wait_periods(12);
      report_read_counts(0, cycle, "after a settle flop and a chain flop");

      settle_reset(REPORT_FIRST_FLOP, 1, REPORT_SETTLE_FIRST, 4);
      settle_reset(REPORT_SETTLE_FIRST, 0, -1, 0);
      report_finish(3);
      report_require("upset report: first data frames after a reset judged", report_first_frames_judged, 1);
    endtask

    task run_report_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "report_capture_edges": test_report_capture_edges();
        "report_two_regions":   test_report_two_regions();
        "report_training":      test_report_training();
        "report_disabled":      test_report_disabled();
        "report_sync_late":     test_report_sync_late();
        "report_reset_start":   test_report_reset_start();
        "report_counts":        test_report_counts();
        "report_settle_window": test_report_settle_window();
        default:                found = 1'b0;
      endcase
    endtask
