// Upset campaign test with the pattern generator and the snapshot buffer at work, included inside mt_conc_tests

    // The generator drives a drawn set of links beside the deserializer's,
    // and the snapshot records the output frames from before the long stretch
    // until a manual trigger after it. The stretch has no register access, so
    // that the campaign can inject there. The report and CRC fields are kept
    // in the table, because the campaign judges each flip by them.
    task test_upset_pattern();
      bit [11:0] links;
      int        length;
      longint    at;
      bring_up(FIELD_TAG | FIELD_CRC | FIELD_REPORT);

      // generator on 4 to 8 links, 4 or 8 entries. Only the replayed entries
      // are loaded, to keep the bring-up short for the campaign's many runs.
      links = pattern_links(4, 8);
      length = rng.range(2, 3);
      pattern_load(0, (1 << length) - 1, links);
      pattern_switch_on(links, length, rng.range(0, 31), 1);
      mixed_cells(40);
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);

      // snapshot armed on the output frames, triggered by hand only. Its
      // status is read only once it has stopped, because the ring pointer
      // moves every crossing and the model refuses a read near the change.
      snapshot_arm(1'b1, 7'h00, 15, 0);
      wait_periods(4);

      // the stretch
      latency_reset();
      latency_from = cycle;
      mixed_cells(20000);
      report_latency("over 20000 crossings with the generator and an armed snapshot");

      // Trigger two cycles after a frame's strobe, well away from the cycle in
      // which an output entry ends, where the specification leaves open which
      // entry takes the trigger. The write lands six cycles after its last
      // clock rise, and the write itself takes about 70 periods.
      at = u_source.phase0_of(u_source.period_next() + 150) + L + 2;
      write_reg(`MT_REG_SNAPSHOT_CTRL, 8'h02, at - 6);
      wait_periods(20);
      snapshot_status();
      snapshot_entries(0, 16, 1'b0);
      snapshot_entries(rng.range(0, 15), 1, 1'b1, active.out_links);
      pattern_read_status();
      read_regs(`MT_REG_LINK_LOCKED_LO, 2);
    endtask

    task run_upset_pattern_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "upset_pattern": test_upset_pattern();
        default:         found = 1'b0;
      endcase
    endtask
