// Flips of the record registers and of the packer's mode value for the upset tests, included inside g_dut

    // Each register holds its inverted bit from just after a falling edge to
    // just before the rising edge, as the upset injection above does. A whole
    // register is forced because a bit of a variable cannot be forced alone.
    logic [5:0]   count_flipped;
    logic [5:0]   half_count_flipped;
    logic [5:0]   packed_count_flipped;
    logic [511:0] record_flipped;
    logic [47:0]  map_flipped;
    logic [8:0]   length_flipped;
    logic [5:0]   cells_flipped;
    logic [2:0]   mode_value_flipped;

    // The selector's checker is off for the two records that the flip may
    // spoil, whose count need not match their map or length, and the
    // packer's around a frame whose mode value is flipped. A test may turn
    // them off a few cycles ahead of its flip, so that no check that started
    // before the flip judges the flipped register. Windows that overlap join.
    localparam int RECORD_CHECKS_OFF = 4 * SLOT;
    localparam int PACKER_CHECKS_OFF = 2 * SLOT;
    longint record_checks_on_at = -1;
    longint packer_checks_on_at = -1;

    always @(negedge clk) begin
      bit [1:0] off;
      off = checks_off_plan.exists(cycle) ? checks_off_plan[cycle] : 2'b00;
      if (record_flip_register.exists(cycle)) off |= (record_flip_register[cycle] == PACKER_MODE) ? 2'b10 : 2'b01;
      if (off[0]) begin
        $assertoff(0, u_dut.u_threshold_sel.u_mt_threshold_sel_checker);
        if (record_checks_on_at < cycle + RECORD_CHECKS_OFF) record_checks_on_at = cycle + RECORD_CHECKS_OFF;
      end
      if (off[1]) begin
        $assertoff(0, u_dut.u_packer.u_packer_checker);
        if (packer_checks_on_at < cycle + PACKER_CHECKS_OFF) packer_checks_on_at = cycle + PACKER_CHECKS_OFF;
      end
      if (cycle == record_checks_on_at) $asserton(0, u_dut.u_threshold_sel.u_mt_threshold_sel_checker);
      if (cycle == packer_checks_on_at) $asserton(0, u_dut.u_packer.u_packer_checker);
    end

    always @(negedge clk) begin
      record_register_e which;
      int               flip_bit;
      if (record_flip_register.exists(cycle)) begin
        which    = record_flip_register[cycle];
        flip_bit = record_flip_bit[cycle];
        #0.1;
        case (which)
          RECORD_COUNT: begin
            record_flip_before[cycle] = u_dut.u_threshold_sel.count_reg;
            count_flipped = u_dut.u_threshold_sel.count_reg ^ (6'd1 << flip_bit);
            force u_dut.u_threshold_sel.count_reg = count_flipped;
          end
          RECORD_HALF_COUNT: begin
            record_flip_before[cycle] = u_dut.u_threshold_sel.half_count_reg;
            half_count_flipped = u_dut.u_threshold_sel.half_count_reg ^ (6'd1 << flip_bit);
            force u_dut.u_threshold_sel.half_count_reg = half_count_flipped;
          end
          RECORD_PACKED_COUNT: begin
            record_flip_before[cycle] = u_dut.u_threshold_sel.packed_count_reg;
            packed_count_flipped = u_dut.u_threshold_sel.packed_count_reg ^ (6'd1 << flip_bit);
            force u_dut.u_threshold_sel.packed_count_reg = packed_count_flipped;
          end
          RECORD_FIELD_COUNT: begin
            record_flipped = 512'(u_dut.u_threshold_sel.record_reg);
            record_flip_before[cycle] = record_flipped[`MT_CNUM_W+:`MT_REC_COUNT_W];
            record_flipped[`MT_CNUM_W+flip_bit] = !record_flipped[`MT_CNUM_W+flip_bit];
            force u_dut.u_threshold_sel.record_reg = record_flipped;
          end
          RECORD_FIELD_MAP: begin
            record_flipped = 512'(u_dut.u_threshold_sel.record_reg);
            record_flip_before[cycle] = record_flipped[`MT_REC_HDR_W+:`MT_CELLS];
            record_flipped[`MT_REC_HDR_W+flip_bit] = !record_flipped[`MT_REC_HDR_W+flip_bit];
            force u_dut.u_threshold_sel.record_reg = record_flipped;
          end
          RECORD_LENGTH: begin
            record_flip_before[cycle] = u_dut.u_threshold_sel.length_reg;
            length_flipped = u_dut.u_threshold_sel.length_reg ^ (9'd1 << flip_bit);
            force u_dut.u_threshold_sel.length_reg = length_flipped;
          end
          RECORD_CELLS: begin
            record_flip_before[cycle] = u_dut.u_threshold_sel.cells_reg;
            cells_flipped = u_dut.u_threshold_sel.cells_reg ^ (6'd1 << flip_bit);
            force u_dut.u_threshold_sel.cells_reg = cells_flipped;
          end
          PACKER_MODE: begin
            record_flip_before[cycle] = u_dut.u_packer.mode_value;
            mode_value_flipped = u_dut.u_packer.mode_value ^ (3'd1 << flip_bit);
            force u_dut.u_packer.mode_value = mode_value_flipped;
          end
          default: begin
            record_flip_before[cycle] = u_dut.u_threshold_sel.map_reg;
            map_flipped = u_dut.u_threshold_sel.map_reg ^ (48'd1 << flip_bit);
            force u_dut.u_threshold_sel.map_reg = map_flipped;
          end
        endcase
        // The mode value is combinational, so its flip is held across the
        // rising edge that takes it. A variable keeps a forced value after
        // its release until its logic runs again, so the value from before
        // the flip is forced back first.
        #0.8;
        if (which == PACKER_MODE) begin
          #0.3;
          mode_value_flipped = mode_value_flipped ^ (3'd1 << flip_bit);
          force u_dut.u_packer.mode_value = mode_value_flipped;
        end
        case (which)
          RECORD_COUNT:        release u_dut.u_threshold_sel.count_reg;
          RECORD_HALF_COUNT:   release u_dut.u_threshold_sel.half_count_reg;
          RECORD_PACKED_COUNT: release u_dut.u_threshold_sel.packed_count_reg;
          RECORD_FIELD_COUNT:  release u_dut.u_threshold_sel.record_reg;
          RECORD_FIELD_MAP:    release u_dut.u_threshold_sel.record_reg;
          RECORD_LENGTH:       release u_dut.u_threshold_sel.length_reg;
          RECORD_CELLS:        release u_dut.u_threshold_sel.cells_reg;
          PACKER_MODE:         release u_dut.u_packer.mode_value;
          default:             release u_dut.u_threshold_sel.map_reg;
        endcase
        record_flips_done++;
      end
    end
