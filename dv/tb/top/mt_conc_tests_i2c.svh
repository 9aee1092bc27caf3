// I2C target and register pointer tests, included inside mt_conc_tests

    // Scripts
    function mt_i2c_request script(i2c_timing_e timing = I2C_TIMING_RANDOM);
      mt_i2c_request request;
      request        = new(I2C_SCRIPT, 0);
      request.timing = timing;
      request.start();
      return request;
    endfunction

    function void send_device(mt_i2c_request request, bit read, int read_address = -1);
      void'(request.send({u_i2c.device, read}, 1, -1, read_address));
    endfunction

    function void send_pointer(mt_i2c_request request, int address);
      send_device(request, 1'b0);
      void'(request.send(8'(address >> 8), 1));
      void'(request.send(8'(address), 1));
    endfunction

    function void send_data(mt_i2c_request request, int address, bit [7:0] data [$]);
      foreach (data[i]) void'(request.send(data[i], 1, (address + i) % 65536));
    endfunction

    // Repeated START or START, then count bytes read from address on
    function void read_from(mt_i2c_request request, int address, int count);
      send_device(request, 1'b1, address);
      for (int i = 0; i < count; i++)
        void'(request.receive((address + i) % 65536, i < count - 1, (address + i + 1) % 65536));
    endfunction

    task read_current(int count, i2c_timing_e timing = I2C_TIMING_RANDOM);
      mt_i2c_request request;
      request        = new(I2C_READ_CURRENT, 0, count);
      request.timing = timing;
      i2c(request);
    endtask

    // Eleven different nonzero bytes in TRAIN_COUNT to TRAIN_WORD (0x0109 to
    // 0x0113), so that a read from the wrong address shows
    task write_marks();
      mt_i2c_request request;
      mt_tb_config   next;
      bit [7:0]      data [$];
      bit [7:0]      base;
      bit            zero;
      do begin
        base = 8'(rng.next());
        zero = 1'b0;
        for (int i = 0; i < 11; i++) if (8'(base + 37 * i) == 8'h00) zero = 1'b1;
      end while (zero);
      for (int i = 0; i < 11; i++) data.push_back(8'(base + 37 * i));
      write_bytes(`MT_REG_TRAIN_COUNT, data);
      next = new();
      next.copy_from(shadow);
      next.train_count = data[0];
      next.header      = data[1];
      next.idle_word   = {data[6], data[5], data[4], data[3]};
      next.train_word  = {data[10], data[9], data[8], data[7]};
      shadow.copy_from(next);
    endtask

    function int mark_address();
      int address;
      address = rng.range(`MT_REG_TRAIN_COUNT, `MT_REG_TRAIN_WORD + 1);
      return (address == `MT_REG_HEADER + 1) ? `MT_REG_IDLE_WORD : address;
    endfunction

    // A STOP or START clocks a bit of its own, since SDA moves while SCL is
    // high. A cut byte therefore gets at most 6 bits before it, so that the
    // condition lands inside the byte and not on its last bit.
    localparam int CUT_BITS_MAX = 6;

    // The register pointer: a transaction cut after every byte and inside
    // bytes, with STOP and with a repeated START, each followed by a read
    // from the pointer that the specification gives
    task test_i2c_pointer();
      mt_i2c_request request;
      bit [7:0]      data [$];
      int            pointer_was;
      int            address;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();

      // the example of the specification: a read of TAG_OFFSET, a write cut
      // after the high byte 0x02, and a current-address read of TRAIN_COUNT
      read_regs(`MT_REG_TAG_OFFSET, 1);
      request = script();
      send_device(request, 1'b0);
      void'(request.send(8'h02, 1));
      request.stop();
      request.pointer_after = `MT_REG_TRAIN_COUNT;
      i2c(request);
      read_current(1);

      // STOP after the device address
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      send_device(request, 1'b0);
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(2);

      // STOP after a high byte
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      send_device(request, 1'b0);
      void'(request.send(8'(rng.range(1, 255)), 1));
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(2);

      // repeated START after the high byte, then a read from the old pointer
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      send_device(request, 1'b0);
      void'(request.send(8'(rng.range(4, 255)), 1));
      request.start();
      read_from(request, pointer_was, 2);
      request.stop();
      request.pointer_after = pointer_was + 2;
      i2c(request);
      read_current(1);

      // STOP after the low byte: the pointer is the new address
      address = mark_address();
      request = script();
      send_pointer(request, address);
      request.stop();
      request.pointer_after = address;
      i2c(request);
      read_current(2);

      // repeated START after the low byte into a new write
      address = mark_address();
      request = script();
      send_pointer(request, rng.range(`MT_REG_GAIN_BASE, `MT_REG_GAIN_BASE + 95));
      request.start();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      request.stop();
      request.pointer_after = address + 1;
      i2c(request);
      read_regs(address, 1);
      read_current(1);

      // STOP inside the high byte and inside the low byte of a new address
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      send_device(request, 1'b0);
      request.partial(8'(rng.range(4, 255)), rng.range(1, CUT_BITS_MAX));
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(1);
      pointer_was = u_i2c.pointer;
      address = mark_address();
      request = script();
      send_device(request, 1'b0);
      void'(request.send(8'(address >> 8), 1));
      request.partial(8'(address), rng.range(1, CUT_BITS_MAX));
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(1);

      // STOP inside a data byte: the bytes before it are written, the cut
      // byte is not, and the pointer follows the last whole byte
      address = rng.range(`MT_REG_IDLE_WORD, `MT_REG_TRAIN_WORD + 1);
      request = script();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      request.partial(8'(rng.next()), rng.range(1, CUT_BITS_MAX));
      request.stop();
      request.pointer_after = address + 1;
      i2c(request);
      read_current(2);
      read_regs(address, 3);

      // START inside a data byte, then a read: the cut byte is not written
      address = mark_address();
      request = script();
      send_pointer(request, address);
      request.partial(8'(rng.next()), rng.range(1, CUT_BITS_MAX));
      request.start();
      read_from(request, address, 2);
      request.stop();
      request.pointer_after = address + 2;
      i2c(request);
      read_current(1);

      // a current-address read after a write, and after a write and a read
      // that end at 0xFFFF
      address = mark_address();
      data.delete();
      data.push_back(8'(rng.next()));
      data.push_back(8'(rng.next()));
      write_bytes(address, data);
      read_current(2);
      data.delete();
      data.push_back(8'(rng.next()));
      write_bytes(16'hFFFF, data);
      read_current(2);
      read_regs(16'hFFFF, 1);
      read_current(2);

      // START and STOP inside the device address
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      request.partial({u_i2c.device, 1'b0}, rng.range(1, CUT_BITS_MAX));
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(1);
      address = mark_address();
      request = script();
      request.partial({u_i2c.device, 1'b0}, rng.range(1, CUT_BITS_MAX));
      request.start();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      request.stop();
      request.pointer_after = address + 1;
      i2c(request);
      read_regs(address, 1);
      wait_periods(10);
      report_target_watch();
    endtask

    // Reads and writes that run across the ends of the register groups and
    // of the map, and writes to every read-only register and to absent ones
    task test_i2c_map_edges();
      int       first [20] = '{16'h0002, 16'h000E, 16'h0012, 16'h001D, 16'h0022, 16'h0025, 16'h002E, 16'h00FF,
                               16'h0112, 16'h012C, 16'h012F, 16'h0133, 16'h01FF, 16'h025E, 16'h035E, 16'h0434,
                               16'h0446, 16'h057E, 16'h059E, 16'hFFFD};
      int       holes [14][2] = '{'{16'h0005, 16'h000F}, '{16'h0015, 16'h0017}, '{16'h001F, 16'h001F},
                                  '{16'h0024, 16'h0026}, '{16'h0032, 16'h00FF}, '{16'h010B, 16'h010B},
                                  '{16'h0114, 16'h011F}, '{16'h0131, 16'h0131}, '{16'h0136, 16'h01FF},
                                  '{16'h0260, 16'h02FF}, '{16'h0360, 16'h03FF}, '{16'h0436, 16'h043F},
                                  '{16'h0448, 16'h04FF}, '{16'h05A0, 16'hFFFF}};
      bit [7:0] data [$];
      int       address;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();

      // reads across every group end
      foreach (first[i]) read_regs(first[i], 6);

      // writes to every read-only register, in runs that skip COMMIT_CTRL,
      // COUNTER_CLEAR and FRAME_COUNTER_CLEAR
      data.delete();
      for (int i = 0; i < 5; i++) data.push_back(8'(rng.next()));
      write_bytes(`MT_REG_ID, data);
      data.delete();
      for (int i = 0; i < 2; i++) data.push_back(8'(rng.next()));
      write_bytes(`MT_REG_COMMIT_STATUS, data);
      data.delete();
      for (int i = 0; i < 11; i++) data.push_back(8'(rng.next()));
      write_bytes(`MT_REG_STROBE_ERR_COUNT, data);
      data.delete();
      for (int i = 0; i < 10; i++) data.push_back(8'(rng.next()));
      write_bytes(`MT_REG_LINK_ERR_FRAMES_LO, data);
      read_regs(`MT_REG_ID, 5);
      read_regs(`MT_REG_COMMIT_STATUS, 2);
      read_regs(`MT_REG_STROBE_ERR_COUNT, 11);
      read_regs(`MT_REG_LINK_ERR_FRAMES_LO, 10);

      // one write in every hole, read back with its neighbours
      foreach (holes[i]) begin
        address = rng.range(holes[i][0], holes[i][1]);
        data.delete();
        data.push_back(8'(rng.range(1, 255)));
        write_bytes(address, data);
        read_regs((address + 65535) % 65536, 3);
      end

      // writes that run from a group through a hole into the next group, and
      // over the end of the map into the build registers
      address = `MT_REG_TRAIN_WORD + rng.range(2, 3);
      data.delete();
      for (int i = address; i <= `MT_REG_FIELD_BASE; i++) data.push_back(8'(rng.next()));
      write_bytes(address, data);
      read_regs(address, data.size() + 1);
      data.delete();
      for (int i = `MT_REG_AUTO_MAX_CELLS; i <= `MT_REG_REPORT_FIELD + 2; i++) data.push_back(8'(rng.next()));
      write_bytes(`MT_REG_AUTO_MAX_CELLS, data);
      read_regs(`MT_REG_AUTO_MAX_CELLS, data.size() + 1);
      data.delete();
      for (int i = 0; i < 6; i++) data.push_back(8'(rng.next()));
      write_bytes(16'hFFFE, data);
      read_regs(16'hFFFE, 8);
      address = `MT_REG_CONV_SHIFT_BASE + rng.range(5, 7);
      data.delete();
      for (int i = 0; i < 12; i++) data.push_back(8'(rng.next()));
      write_bytes(address, data);
      read_regs(address, 12);
      wait_periods(10);
      report_target_watch();
    endtask

    // Other device addresses: no acknowledge, no byte driven, no write, and
    // the target answers the next START, also a repeated one
    task test_i2c_other_device();
      mt_i2c_request request;
      bit [6:0]      other;
      bit [7:0]      data [$];
      int            address;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();
      read_regs(mark_address(), 1);

      for (int b = 0; b < 7; b++) begin
        other   = u_i2c.device ^ (7'd1 << b);
        address = mark_address();
        request = new(I2C_SCRIPT, 0);
        request.start();
        if (rng.chance(50)) begin
          // a write that would hit a marked register
          void'(request.send({other, 1'b0}, 0));
          void'(request.send(8'(address >> 8), 0));
          void'(request.send(8'(address), 0));
          void'(request.send(8'(rng.next()), 0));
        end else begin
          // a read: the bytes must come back as all ones
          void'(request.send({other, 1'b1}, 0));
          void'(request.receive(-1, 1'b1));
          void'(request.receive(-1, 1'b0));
        end
        if (rng.chance(50)) begin
          request.stop();
          request.pointer_after = u_i2c.pointer;
          i2c(request);
          read_current(1);
          read_regs(address, 1);
        end else begin
          // a repeated START to this target is answered
          request.start();
          send_pointer(request, address);
          data.delete();
          data.push_back(8'(rng.next()));
          send_data(request, address, data);
          request.stop();
          request.pointer_after = address + 1;
          i2c(request);
          read_current(1);
          read_regs(address, 1);
        end
      end
      wait_periods(10);
      report_target_watch();
    endtask

    // A reset in the middle of a transfer. The target lets SDA go at once,
    // ignores the rest of the transfer, and answers the next START. A cut in
    // an SCL high phase drops rst_n 2 cycles after SCL rises, and one in a
    // low phase low_first to low_last cycles after SCL falls.
    task reset_in_transfer(mt_i2c_request request, bit drives, int low_first = 0, int low_last = 0);
      longint c0;
      longint c1;
      logic   oe_was;
      u_i2c.reset_cycle = -1;
      u_i2c.requests.push_back(request);
      while (u_i2c.reset_cycle < 0) @(negedge clk);
      c0 = u_i2c.reset_cycle + ((low_last > 0) ? rng.range(low_first, low_last) : 2);
      c1 = c0 + rng.range(3, 40);
      reset_from = c0;
      reset_to   = c1;
      u_i2c.answer_from = c1 + 2;
      u_source.plan_reset(c0, c1);

      // i2c_sda_oe just after the edge that starts cycle c0, and 0.1 ns after
      // rst_n falls in the middle of c0
      wait_cycle(c0 - 1);
      #1.1;
      oe_was = i2c_sda_oe;
      @(negedge clk);
      rst_n = 1'b0;
      tb_log.stim($sformatf("reset %0d %0d", c0, c1));
      #0.1;
      if (WITH_DUT != 0 && drives && oe_was !== 1'b1)
        tb_log.error($sformatf("target not driving SDA in cycle %0d, where the reset is to release it", c0));
      if (WITH_DUT != 0 && i2c_sda_oe !== 1'b0)
        tb_log.error($sformatf("i2c_sda_oe is %b after rst_n fell in cycle %0d", i2c_sda_oe, c0));
      wait_cycle(c1);
      rst_n = 1'b1;
      u_source.fcmd_plan[u_source.period_next()+4] = `MT_FCMD_CROSSING_RESET;
      while (!request.done) @(posedge clk);
      @(negedge clk);
      u_i2c.reset_cycle = -1;
      u_i2c.answer_from = -1;
      if (request.pointer_after < 0) u_i2c.pointer = -1;
      shadow.set_reset();
      active.set_reset();
    endtask

    task test_i2c_reset_cut();
      mt_i2c_request request;
      mt_i2c_step    step;
      bit [7:0]      data [$];
      int            zero_bits [4] = '{7, 5, 4, 1};
      int            address;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();

      // reset in the acknowledge of the device address; the bytes after it
      // find the target idle
      address = mark_address();
      request = script();
      step = request.send({u_i2c.device, 1'b0}, -1);
      step.reset_bit = 8;
      void'(request.send(8'(address >> 8), -1));
      void'(request.send(8'(address), -1));
      void'(request.send(8'(rng.next()), -1, address));
      request.stop();
      reset_in_transfer(request, 1'b1);
      read_regs(`MT_REG_ID, 5);
      read_regs(address, 2);

      // reset in a 0 bit of ID as it is read; the bits before it are checked
      request = script();
      send_pointer(request, `MT_REG_ID);
      request.start();
      send_device(request, 1'b1, `MT_REG_ID);
      step = request.receive(`MT_REG_ID, 1'b1, `MT_REG_REVISION);
      step.reset_bit = zero_bits[rng.range(0, 3)];
      void'(request.receive(-1, 1'b0));
      request.stop();
      reset_in_transfer(request, 1'b1);
      read_regs(`MT_REG_ID, 2);

      // reset inside the second data byte of a write; the first is lost to
      // the reset and the third finds the target idle
      write_marks();
      address = rng.range(`MT_REG_IDLE_WORD, `MT_REG_TRAIN_WORD + 1);
      request = script();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      step = request.send(8'(rng.next()), -1, address + 1);
      step.reset_bit = rng.range(0, 7);
      void'(request.send(8'(rng.next()), -1, address + 2));
      request.stop();
      reset_in_transfer(request, 1'b0);
      read_regs(address, 3);

      // the block works again once configured
      write_marks();
      read_regs(`MT_REG_TRAIN_COUNT, 11);
      shadow.tag_offset = u_source.fe_delay;
      write_reg(`MT_REG_TAG_OFFSET, 8'(u_source.fe_delay));
      commit_and_wait();
      wait_periods(20);
      report_target_watch();
    endtask

    // Bus timing at the limits of the specification: SDA moved exactly 4
    // cycles from the SCL edges, slow and uneven clocks, and pulses of 1 and 2
    // cycles on SCL and SDA that the target's filter must drop
    task test_i2c_timing();
      i2c_glitch_e   kinds [3] = '{GLITCH_SCL_HIGH, GLITCH_SCL_LOW, GLITCH_SDA};
      i2c_timing_e   timings [3] = '{I2C_TIMING_LIMITS, I2C_TIMING_SLOW, I2C_TIMING_RANDOM};
      mt_i2c_request request;
      mt_i2c_step    step;
      bit [7:0]      data [$];
      int            address;
      bring_up();
      u_i2c.watch_target = 1'b1;

      // whole transfers at each timing
      foreach (timings[t]) begin
        address = mark_address();
        data.delete();
        for (int i = 0; i < 3; i++) data.push_back(8'(rng.next()));
        request        = new(I2C_WRITE, address);
        request.data   = data;
        request.timing = timings[t];
        i2c(request);
        request        = new(I2C_READ, address - 1, 5);
        request.timing = timings[t];
        i2c(request);
        read_current(2, timings[t]);
      end

      // each kind of pulse in every byte of a write and of a read
      foreach (kinds[g]) begin
        address = mark_address();
        request = script(timings[g]);
        step = request.send({u_i2c.device, 1'b0}, 1);
        step.glitch = kinds[g];
        step = request.send(8'(address >> 8), 1);
        step.glitch = kinds[g];
        step = request.send(8'(address), 1);
        step.glitch = kinds[g];
        step = request.send(8'(rng.next()), 1, address);
        step.glitch = kinds[g];
        step = request.send(8'(rng.next()), 1, address + 1);
        step.glitch = kinds[g];
        request.stop();
        request.pointer_after = address + 2;
        i2c(request);

        request = script(timings[g]);
        send_pointer(request, address);
        request.start();
        step = request.send({u_i2c.device, 1'b1}, 1, -1, address);
        step.glitch = kinds[g];
        for (int i = 0; i < 3; i++) begin
          step = request.receive(address + i, i < 2, address + i + 1);
          if (kinds[g] != GLITCH_SDA) step.glitch = kinds[g];
        end
        request.stop();
        request.pointer_after = address + 3;
        i2c(request);
        read_current(1);
      end
      wait_periods(10);
      report_target_watch();
    endtask

    // A STOP or repeated START after seven bits of a byte. The rise of SCL
    // before the condition clocks the eighth bit (0 before a STOP, 1 before a
    // START), so the byte is whole and taken, and the controller writes the
    // stimulus record of a data byte at that rise.
    task test_i2c_cut_seven();
      mt_i2c_request request;
      bit [7:0]      data [$];
      int            pointer_was;
      int            address;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();

      // a data byte and STOP: written with bit 0 clear, the pointer after it
      address = mark_address();
      request = script();
      send_pointer(request, address);
      request.partial(8'(rng.next()), 7, address);
      request.stop();
      request.pointer_after = address + 1;
      i2c(request);
      read_current(2);
      read_regs(address, 1);

      // a second data byte and a repeated START: written with bit 0 set, then
      // a current-address read from the byte after it
      address = mark_address();
      request = script();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      request.partial(8'(rng.next()), 7, address + 1);
      request.start();
      read_from(request, address + 2, 2);
      request.stop();
      request.pointer_after = address + 4;
      i2c(request);
      read_regs(address, 3);

      // the register address low byte and STOP: the pointer takes the
      // address with bit 0 clear
      address = mark_address();
      request = script();
      send_device(request, 1'b0);
      void'(request.send(8'(address >> 8), 1));
      request.partial(8'(address), 7);
      request.stop();
      request.pointer_after = address & 16'hFFFE;
      i2c(request);
      read_current(2);

      // the low byte and a repeated START: bit 0 set, and a read from there
      address = mark_address();
      request = script();
      send_device(request, 1'b0);
      void'(request.send(8'(address >> 8), 1));
      request.partial(8'(address), 7);
      request.start();
      read_from(request, address | 1, 2);
      request.stop();
      request.pointer_after = (address | 1) + 2;
      i2c(request);
      read_current(1);

      // the high byte and STOP, and the high byte and a repeated START: the
      // pointer stays
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      send_device(request, 1'b0);
      request.partial(8'(rng.next()), 7);
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(1);
      pointer_was = u_i2c.pointer;
      request = script();
      send_device(request, 1'b0);
      request.partial(8'(rng.next()), 7);
      request.start();
      read_from(request, pointer_was, 2);
      request.stop();
      request.pointer_after = pointer_was + 2;
      i2c(request);
      read_current(1);

      // the device address and STOP: no effect
      read_regs(mark_address(), 1);
      pointer_was = u_i2c.pointer;
      request = script();
      request.partial({u_i2c.device, 1'b0}, 7);
      request.stop();
      request.pointer_after = pointer_was;
      i2c(request);
      read_current(1);

      // the device address and a repeated START, which makes it a read
      // address that is never acknowledged, then a write
      address = mark_address();
      request = script();
      request.partial({u_i2c.device, 1'b0}, 7);
      request.start();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      request.stop();
      request.pointer_after = address + 1;
      i2c(request);
      read_regs(address, 1);
      read_current(1);
      wait_periods(10);
      report_target_watch();
    endtask

    // Resets with SCL low, in a byte and in an acknowledge, with the target
    // driving SDA and without. A cut where the target drives drops rst_n 10
    // to 14 cycles after SCL falls, once the target has moved SDA and before
    // SCL rises again.
    localparam int DRIVEN_FIRST = 10;
    localparam int LOW_LAST = 14;

    task test_i2c_reset_low();
      mt_i2c_request request;
      mt_i2c_step    step;
      bit [7:0]      data [$];
      int            zero_bits [4] = '{7, 5, 4, 1};
      int            address;
      int            target;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();

      // the device address acknowledge, which the target pulls low
      address = mark_address();
      request = script();
      step = request.send({u_i2c.device, 1'b0}, -1);
      step.reset_low_bit = 8;
      void'(request.send(8'(address >> 8), -1));
      void'(request.send(8'(address), -1));
      void'(request.send(8'(rng.next()), -1, address));
      request.stop();
      reset_in_transfer(request, 1'b1, DRIVEN_FIRST, LOW_LAST);
      read_regs(address, 2);

      // a 0 bit of ID being read, which the target pulls low; the bits
      // before it are checked
      request = script();
      send_pointer(request, `MT_REG_ID);
      request.start();
      send_device(request, 1'b1, `MT_REG_ID);
      step = request.receive(`MT_REG_ID, 1'b1, `MT_REG_REVISION);
      step.reset_low_bit = zero_bits[rng.range(0, 3)];
      void'(request.receive(-1, 1'b0));
      request.stop();
      reset_in_transfer(request, 1'b1, DRIVEN_FIRST, LOW_LAST);
      read_regs(`MT_REG_ID, 2);

      // the first low phase of a read byte, before the target takes it
      write_marks();
      address = mark_address();
      request = script();
      send_pointer(request, address);
      request.start();
      send_device(request, 1'b1, address);
      step = request.receive(address, 1'b0);
      step.reset_low_bit = 7;
      request.stop();
      reset_in_transfer(request, 1'b0, 1, 6);
      read_regs(address, 1);

      // the controller's acknowledge after a whole read byte: the next byte
      // is not driven
      request = script();
      send_pointer(request, `MT_REG_ID);
      request.start();
      send_device(request, 1'b1, `MT_REG_ID);
      step = request.receive(`MT_REG_ID, 1'b1, `MT_REG_REVISION);
      step.reset_low_bit = 8;
      void'(request.receive(-1, 1'b1));
      void'(request.receive(-1, 1'b0));
      request.stop();
      reset_in_transfer(request, 1'b0, 1, LOW_LAST);
      read_regs(`MT_REG_ID, 2);

      // inside the second data byte of a write; after the reset a repeated
      // START opens a write that must be answered
      write_marks();
      address = rng.range(`MT_REG_IDLE_WORD, `MT_REG_TRAIN_WORD + 1);
      target  = mark_address();
      request = script();
      send_pointer(request, address);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, address, data);
      step = request.send(8'(rng.next()), -1, address + 1);
      step.reset_low_bit = rng.range(0, 7);
      void'(request.send(8'(rng.next()), -1, address + 2));
      request.start();
      send_pointer(request, target);
      data.delete();
      data.push_back(8'(rng.next()));
      send_data(request, target, data);
      request.stop();
      request.pointer_after = target + 1;
      reset_in_transfer(request, 1'b0, 1, LOW_LAST);
      read_current(1);
      read_regs(address, 3);
      read_regs(target, 1);

      // the acknowledge of a written data byte, which the target pulls low
      write_marks();
      address = mark_address();
      request = script();
      send_pointer(request, address);
      void'(request.send(8'(rng.next()), -1, address));
      step = request.send(8'(rng.next()), -1, address + 1);
      step.reset_low_bit = 8;
      void'(request.send(8'(rng.next()), -1, address + 2));
      request.stop();
      reset_in_transfer(request, 1'b1, DRIVEN_FIRST, LOW_LAST);
      read_regs(address, 3);

      // the block works again once configured
      write_marks();
      read_regs(`MT_REG_TRAIN_COUNT, 11);
      shadow.tag_offset = u_source.fe_delay;
      write_reg(`MT_REG_TAG_OFFSET, 8'(u_source.fe_delay));
      commit_and_wait();
      wait_periods(20);
      report_target_watch();
    endtask

    // A reset with the bus idle, and a transfer whose START falls at the pin
    // `early` cycles before the first cycle after reset
    task reset_then_start(mt_i2c_request request, int early);
      longint c0;
      longint c1;
      c0 = cycle + `MT_I2C_MIN_PHASE + rng.range(2, 30);
      c1 = c0 + rng.range(3, 40);
      request.start_at = c1 + 2 - early;
      u_i2c.requests.push_back(request);
      reset_from = c0;
      reset_to   = c1;
      u_source.plan_reset(c0, c1);
      wait_cycle(c0);
      rst_n = 1'b0;
      tb_log.stim($sformatf("reset %0d %0d", c0, c1));
      wait_cycle(c1);
      rst_n = 1'b1;
      u_source.fcmd_plan[u_source.period_next()+4] = `MT_FCMD_CROSSING_RESET;
      while (!request.done) @(posedge clk);
      @(negedge clk);
      if (request.kind == I2C_SCRIPT && request.pointer_after < 0) u_i2c.pointer = -1;
      shadow.set_reset();
      active.set_reset();
    endtask

    // The first START answered after reset: one in the first cycle after
    // reset is, one in the cycle before is not
    task test_i2c_reset_start();
      mt_i2c_request request;
      bit [7:0]      data [$];
      int            address;
      int            target;
      bring_up();
      u_i2c.watch_target = 1'b1;
      write_marks();

      // a read and a write whose START falls in the first cycle after reset
      request = new(I2C_READ, mark_address(), 3);
      reset_then_start(request, 0);
      read_current(1);
      address = mark_address();
      data.delete();
      for (int i = 0; i < 2; i++) data.push_back(8'(rng.range(1, 255)));
      request      = new(I2C_WRITE, address);
      request.data = data;
      reset_then_start(request, 0);
      read_regs(address, 2);

      // a write whose START falls in the last cycle of reset: nothing is
      // acknowledged or written
      address = mark_address();
      request = script();
      void'(request.send({u_i2c.device, 1'b0}, 0));
      void'(request.send(8'(address >> 8), 0));
      void'(request.send(8'(address), 0));
      void'(request.send(8'(rng.range(1, 255)), 0));
      request.stop();
      reset_then_start(request, 1);
      read_regs(address, 2);

      // a read whose START falls in the last cycle of reset: no byte driven,
      // and a repeated START after it is answered
      target  = mark_address();
      request = script();
      void'(request.send({u_i2c.device, 1'b1}, 0));
      void'(request.receive(-1, 1'b1));
      void'(request.receive(-1, 1'b0));
      request.start();
      send_pointer(request, target);
      data.delete();
      data.push_back(8'(rng.range(1, 255)));
      send_data(request, target, data);
      request.stop();
      request.pointer_after = target + 1;
      reset_then_start(request, 1);
      read_current(1);
      read_regs(target, 1);

      // the block works again once configured
      write_marks();
      read_regs(`MT_REG_TRAIN_COUNT, 11);
      shadow.tag_offset = u_source.fe_delay;
      write_reg(`MT_REG_TAG_OFFSET, 8'(u_source.fe_delay));
      commit_and_wait();
      wait_periods(20);
      report_target_watch();
    endtask

    // REVISION and the upset report entry: reset values, writes with junk in
    // the unused bits, a run from the CRC entry into the hole after the
    // report entry, and the reset values again after a reset in mid-run
    task report_entry_expect(int start, bit enable, string what);
      read_expect(`MT_REG_REPORT_FIELD, 8'(start), what);
      read_expect(`MT_REG_REPORT_FIELD + 1, {enable, 6'd0, 1'(start >> 8)}, what);
    endtask

    task test_i2c_report_field();
      bit [7:0] data [$];
      bit [7:0] low;
      bit [7:0] high;
      longint   release_at;
      power_up();
      read_expect(`MT_REG_REVISION, `MT_REVISION_VALUE, "REVISION after reset");
      report_entry_expect(`MT_RST_START_REPORT, 1'(`MT_RST_FIELD_ENABLE >> `MT_FIELD_REPORT), "report entry after reset");
      read_regs(`MT_REG_CRC_FIELD, 5);

      // single bytes, then the high byte with every unused bit set and with none
      repeat (6) begin
        low = 8'(rng.next());
        high = 8'(rng.next());
        write_reg(`MT_REG_REPORT_FIELD, low);
        write_reg(`MT_REG_REPORT_FIELD + 1, high);
        report_entry_expect({high[0], low}, high[7], $sformatf("report entry written %02h %02h", low, high));
      end
      write_reg(`MT_REG_REPORT_FIELD + 1, 8'hFF);
      read_expect(`MT_REG_REPORT_FIELD + 1, 8'h81, "report high byte written FF");
      write_reg(`MT_REG_REPORT_FIELD + 1, 8'h7E);
      read_expect(`MT_REG_REPORT_FIELD + 1, 8'h00, "report high byte written 7E");

      // one run over both entries into the hole at 0x0136
      data.delete();
      for (int i = 0; i < 5; i++) data.push_back(8'(rng.next()));
      write_bytes(`MT_REG_CRC_FIELD, data);
      read_expect(`MT_REG_CRC_FIELD, data[0], "CRC low byte in a run");
      read_expect(`MT_REG_CRC_FIELD + 1, data[1] & 8'h81, "CRC high byte in a run");
      report_entry_expect({data[3][0], data[2]}, data[3][7], "report entry in a run");
      read_expect(`MT_REG_REPORT_FIELD + 2, 8'h00, "hole after the report entry");
      read_regs(`MT_REG_CRC_FIELD, 6);

      write_reg(`MT_REG_REVISION, 8'(rng.next()));
      read_expect(`MT_REG_REVISION, `MT_REVISION_VALUE, "REVISION after a write");

      // a reset in mid-run clears the entry
      write_reg(`MT_REG_REPORT_FIELD, 8'(rng.range(1, 255)));
      write_reg(`MT_REG_REPORT_FIELD + 1, 8'h81);
      release_at = u_source.phase0_of(u_source.period_next() + 8) - rng.range(0, 12);
      reset_block(release_at - rng.range(3, 60), release_at);
      u_source.fcmd_plan[u_source.period_next() + 4] = `MT_FCMD_CROSSING_RESET;
      wait_periods(8);
      read_expect(`MT_REG_REVISION, `MT_REVISION_VALUE, "REVISION after a reset in mid-run");
      report_entry_expect(`MT_RST_START_REPORT, 1'(`MT_RST_FIELD_ENABLE >> `MT_FIELD_REPORT),
                          "report entry after a reset in mid-run");
      read_regs(`MT_REG_CRC_FIELD, 5);
    endtask

    function void report_target_watch();
      if (WITH_DUT == 0) return;
      $display("target timing: %0d changes of i2c_sda_oe watched", sda_oe_changes);
      if (sda_oe_changes == 0) tb_log.error("target timing: no change of i2c_sda_oe was watched");
    endfunction

    task run_i2c_test(string name, output bit known);
      known = 1'b1;
      case (name)
        "i2c_pointer":      test_i2c_pointer();
        "i2c_map_edges":    test_i2c_map_edges();
        "i2c_other_device": test_i2c_other_device();
        "i2c_reset_cut":    test_i2c_reset_cut();
        "i2c_timing":       test_i2c_timing();
        "i2c_cut_seven":    test_i2c_cut_seven();
        "i2c_reset_low":    test_i2c_reset_low();
        "i2c_reset_start":  test_i2c_reset_start();
        "i2c_report_field": test_i2c_report_field();
        default:            known = 1'b0;
      endcase
    endtask
