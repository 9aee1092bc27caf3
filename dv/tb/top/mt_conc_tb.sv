// Top-level testbench of mt_conc
`timescale 1ns / 1ps
`include "mt_defs.vh"

module mt_conc_tb #(
    parameter int WITH_DUT  = 1,
    parameter int MAX_LINKS = 13,
    parameter int ACC_W     = 16,
    parameter int BUF_DEPTH = 12
);
  import mt_tb_pkg::*;

  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int L = `MT_L;
  localparam int CROSSINGS = `MT_CROSSINGS;

  // Clock and cycle numbers: cycle c ends with the rising edge that samples
  // its inputs, and every testbench process acts at the falling edge inside it.
  bit     clk = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (tb_log != null) tb_log.flush();
    cycle <= cycle + 1;
  end

  // Ports
  logic                          rst_n = 1'b1;
  logic [`MT_IN_LINKS*32-1:0]    s_link_data;
  logic                          s_link_strobe;
  logic [`MT_FCMD_W-1:0]         s_fast_cmd;
  bit                            i2c_scl;
  bit                            sda_pull;
  logic                          i2c_sda;
  logic                          i2c_sda_oe;
  logic [2:0]                    i2c_addr = 3'd0;
  logic [MAX_LINKS*32-1:0]       m_link_data;
  logic                          m_link_strobe;
  logic                          watch_en;

  assign i2c_sda = !(sda_pull || i2c_sda_oe);

  // Power-up reset. We drop rst_n just after time 0 rather than start it low,
  // because a level held from time 0 gives the synchronizer's asynchronous
  // clear no edge, and its flops would keep their random start values.
  initial #0.1 rst_n = 1'b0;

  mt_link_source u_source (
      .clk        (clk),
      .cycle      (cycle),
      .link_data  (s_link_data),
      .link_strobe(s_link_strobe),
      .fast_cmd   (s_fast_cmd),
      .watch_en   (watch_en)
  );

  mt_i2c_ctrl u_i2c (
      .clk     (clk),
      .cycle   (cycle),
      .sda     (i2c_sda),
      .scl     (i2c_scl),
      .sda_pull(sda_pull)
  );

  // Upsets that pass B injects, by cycle
  typedef enum int {
    UPSET_CONFIG,
    UPSET_CONFIG_OTHER,
    UPSET_CONTROL
  } upset_kind_e;
  upset_kind_e upset_plan[longint];
  int          upsets_done = 0;

  // Flips of the record registers of the threshold-sum selector, and of the
  // mode value that the packer takes, by cycle
  typedef enum int {
    RECORD_COUNT,
    RECORD_HALF_COUNT,
    RECORD_PACKED_COUNT,
    RECORD_FIELD_COUNT,
    RECORD_MAP,
    RECORD_FIELD_MAP,
    RECORD_LENGTH,
    RECORD_CELLS,
    PACKER_MODE
  } record_register_e;
  record_register_e record_flip_register[longint];
  int               record_flip_bit[longint];
  // Map bits of threshold-sum records flipped, by the cycle of their token's start
  int               record_map_plan[longint];
  longint           record_flip_before[longint];
  int               record_flips_done = 0;

  // Checkers that a test turns off ahead of its flips, by cycle: bit 0 the
  // selector's, bit 1 the packer's
  bit [1:0]         checks_off_plan[longint];

  // Frame bits that a test checks itself, by cycle, and the expected values
  // the scoreboard then sees in their place
  bit [FRAME_BITS-1:0] scoreboard_mask[longint];
  bit [FRAME_BITS-1:0] scoreboard_fill[longint];

  // Bits of the output register that a test inverts, by the cycle in which
  // the flip takes effect
  bit [FRAME_BITS-1:0] output_flip_plan[longint];
  int                  output_flips_done = 0;

  // Upset report flips. Each cell below sits in the region of its entry in
  // REPORT_CELL_REGION. The plan keeps the regions by mismatch cycle, which
  // are the stimulus records, and the cells by the cycle whose closing edge
  // sees the flip. The first flop of a synchronizer chain is flipped a cycle
  // before its mismatch, since the chain only shows it one edge later. The
  // last two cells are taken only by name: a first chain flop and a first
  // settle flop, whose flip is a mismatch in two cycles.
  localparam int REPORT_CELLS = 23;
  localparam int REPORT_DRAWN_CELLS = 21;
  localparam int REPORT_CHAIN_SYNC = 7;
  localparam int REPORT_FIRST_FLOP = 8;
  localparam int REPORT_OTHER_FIRST_FLOP = 21;
  localparam int REPORT_SETTLE_FIRST = 22;
  localparam int REPORT_CELL_REGION[REPORT_CELLS] = '{
      0, 0, 0, 0,
      1, 1, 1, 1, 1, 1,
      2, 2, 2, 2,
      3, 3, 3, 3, 3, 3, 3,
      1, 1
  };

  function automatic bit report_first_flop(int index);
    return index == REPORT_FIRST_FLOP || index == REPORT_OTHER_FIRST_FLOP;
  endfunction

  function automatic bit report_chain_flop(int index);
    return index == REPORT_CHAIN_SYNC || report_first_flop(index);
  endfunction

  // Regions that each data frame must report, by mismatch cycle, and the
  // stimulus records: regions of other cells, and the chain mismatches,
  // which the stimulus marks because the settle window drops them
  bit [`MT_REPORT_W-1:0] report_upset_plan[longint];
  bit [`MT_REPORT_W-1:0] report_record_plan[longint];
  bit                    report_chain_plan[longint];
  // Cycle in which rst_n rises for the reset that the flips are planned around
  longint                report_release_at = 0;
  int                    report_flip_plan[longint][$];
  int                    report_flips_done = 0;

  // Releases at which one synchronizer chain (0 to 2) samples rst_n an edge
  // late, by the cycle in which rst_n rises
  int                    late_chain_plan[longint];
  int                    late_chains_done = 0;

  // Upset report check, by the cycle of each frame's strobe (see report_frame)
  bit                    report_check_on = 1'b0;
  bit                    report_training[longint];
  longint                report_window_from = 0;
  bit [`MT_REPORT_W-1:0] report_expected[longint];
  int                    report_frames = 0;
  int                    report_frames_set = 0;
  int                    report_region_frames[`MT_REPORT_W];
  bit                    report_first_frame[longint];
  int                    report_first_frames_judged = 0;

  if (WITH_DUT != 0) begin : g_dut
    mt_conc #(
        .MAX_LINKS(MAX_LINKS),
        .ACC_W    (ACC_W),
        .BUF_DEPTH(BUF_DEPTH)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_link_data  (s_link_data),
        .s_link_strobe(s_link_strobe),
        .s_fast_cmd   (s_fast_cmd),
        .i2c_scl      (i2c_scl),
        .i2c_sda_in   (i2c_sda),
        .i2c_sda_oe   (i2c_sda_oe),
        .i2c_addr     (i2c_addr),
        .m_link_data  (m_link_data),
        .m_link_strobe(m_link_strobe)
    );

    mt_conc_port_checker #(
        .MAX_LINKS(MAX_LINKS)
    ) u_port_checker (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_link_strobe(s_link_strobe),
        .watch_en     (watch_en),
        .i2c_sda_oe   (i2c_sda_oe),
        .m_link_data  (m_link_data),
        .m_link_strobe(m_link_strobe)
    );

    // The netlist keeps no RTL hierarchy, so its build leaves the injection
    // out and the upset counter test cannot run on it.
`ifndef MT_GATE_LEVEL
    // Upset injection for the counter tests: one copy of a hardened cell holds
    // its inverted bit from just after a falling edge to just before the
    // rising edge, so exactly one edge sees the flip. The forced value is
    // taken first, because a force follows its right-hand side.
    logic [7:0] upset_value;

    always @(negedge clk) begin
      upset_kind_e kind;
      if (upset_plan.exists(cycle)) begin
        kind = upset_plan[cycle];
        #0.1;
        case (kind)
          UPSET_CONFIG: begin
            upset_value = {7'd0, !u_dut.u_cfg_rad.u_active.u_align.g_bit[0].u_bit.copy_b_reg};
            force u_dut.u_cfg_rad.u_active.u_align.g_bit[0].u_bit.copy_b_reg = upset_value[0];
          end
          UPSET_CONFIG_OTHER: begin
            upset_value = {7'd0, !u_dut.u_cfg_rad.u_active.u_tag.g_bit[0].u_bit.copy_a_reg};
            force u_dut.u_cfg_rad.u_active.u_tag.g_bit[0].u_bit.copy_a_reg = upset_value[0];
          end
          default: begin
            upset_value = u_dut.u_time_base.u_orbit.copy_c_reg ^ 8'd1;
            force u_dut.u_time_base.u_orbit.copy_c_reg = upset_value;
          end
        endcase
        #0.8;
        case (kind)
          UPSET_CONFIG:       release u_dut.u_cfg_rad.u_active.u_align.g_bit[0].u_bit.copy_b_reg;
          UPSET_CONFIG_OTHER: release u_dut.u_cfg_rad.u_active.u_tag.g_bit[0].u_bit.copy_a_reg;
          default:            release u_dut.u_time_base.u_orbit.copy_c_reg;
        endcase
        upsets_done++;
      end
    end

    // Upset report flips, with the same timing as the counter upsets above.
    // Each cell gets its own forced value, so that cells of one cycle never
    // share one.
    logic [127:0] report_value[REPORT_CELLS];

    always @(negedge clk) begin
      int cells[$];
      if (report_flip_plan.exists(cycle)) begin
        cells = report_flip_plan[cycle];
        #0.1;
        foreach (cells[i]) begin
          case (cells[i])
            0: begin
              report_value[0] = !u_dut.u_cfg_rad.u_active.u_align.g_bit[0].u_bit.copy_b_reg;
              force u_dut.u_cfg_rad.u_active.u_align.g_bit[0].u_bit.copy_b_reg = report_value[0][0];
            end
            1: begin
              report_value[1] = !u_dut.u_cfg_rad.u_active.u_pack.g_bit[5].u_bit.copy_c_reg;
              force u_dut.u_cfg_rad.u_active.u_pack.g_bit[5].u_bit.copy_c_reg = report_value[1][0];
            end
            2: begin
              report_value[2] = !u_dut.u_cfg_rad.u_regs.u_settings.g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_a_reg;
              force u_dut.u_cfg_rad.u_regs.u_settings.g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_a_reg =
                  report_value[2][0];
            end
            3: begin
              report_value[3] = !u_dut.u_cfg_rad.u_regs.u_gain.g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_b_reg;
              force u_dut.u_cfg_rad.u_regs.u_gain.g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_b_reg = report_value[3][0];
            end
            4: begin
              report_value[4] = u_dut.u_time_base.u_orbit.copy_c_reg ^ 1'b1;
              force u_dut.u_time_base.u_orbit.copy_c_reg = report_value[4];
            end
            5: begin
              report_value[5] = u_dut.u_time_base.u_phase.copy_a_reg ^ 1'b1;
              force u_dut.u_time_base.u_phase.copy_a_reg = report_value[5];
            end
            6: begin
              report_value[6] = u_dut.u_time_base.u_locked.copy_b_reg ^ 1'b1;
              force u_dut.u_time_base.u_locked.copy_b_reg = report_value[6];
            end
            7: begin
              report_value[7] = !u_dut.u_reset_sync.chain_b_sync_reg;
              force u_dut.u_reset_sync.chain_b_sync_reg = report_value[7][0];
            end
            8: begin
              report_value[8] = !u_dut.u_reset_sync.chain_c_meta_reg;
              force u_dut.u_reset_sync.chain_c_meta_reg = report_value[8][0];
            end
            9: begin
              report_value[9] = !u_dut.u_reset_sync.settle_a_second_reg;
              force u_dut.u_reset_sync.settle_a_second_reg = report_value[9][0];
            end
            10: begin
              report_value[10] = u_dut.u_link_aligner.g_link[0].u_lock.u_lock_flag.copy_a_reg ^ 1'b1;
              force u_dut.u_link_aligner.g_link[0].u_lock.u_lock_flag.copy_a_reg = report_value[10];
            end
            11: begin
              report_value[11] = u_dut.u_link_aligner.g_link[6].u_lock.u_run_counts.copy_b_reg ^ 1'b1;
              force u_dut.u_link_aligner.g_link[6].u_lock.u_run_counts.copy_b_reg = report_value[11];
            end
            12: begin
              report_value[12] = u_dut.u_link_aligner.g_link[11].u_lock.u_lock_offset.copy_c_reg ^ 1'b1;
              force u_dut.u_link_aligner.g_link[11].u_lock.u_lock_offset.copy_c_reg = report_value[12];
            end
            13: begin
              report_value[13] = u_dut.u_link_aligner.g_link[3].u_lock.u_loss_count.copy_a_reg ^ 1'b1;
              force u_dut.u_link_aligner.g_link[3].u_lock.u_loss_count.copy_a_reg = report_value[13];
            end
            14: begin
              report_value[14] = u_dut.u_payload_buffer.u_head.copy_a_reg ^ 1'b1;
              force u_dut.u_payload_buffer.u_head.copy_a_reg = report_value[14];
            end
            15: begin
              report_value[15] = u_dut.u_packer.u_train_left.copy_b_reg ^ 1'b1;
              force u_dut.u_packer.u_train_left.copy_b_reg = report_value[15];
            end
            16: begin
              report_value[16] = u_dut.u_cfg_rad.u_i2c.u_state.copy_c_reg ^ 1'b1;
              force u_dut.u_cfg_rad.u_i2c.u_state.copy_c_reg = report_value[16];
            end
            17: begin
              report_value[17] = u_dut.u_cfg_rad.u_commit.u_armed.copy_a_reg ^ 1'b1;
              force u_dut.u_cfg_rad.u_commit.u_armed.copy_a_reg = report_value[17];
            end
            18: begin
              report_value[18] = u_dut.u_cfg_rad.u_counters.g_counter[2].u_count.copy_b_reg ^ 1'b1;
              force u_dut.u_cfg_rad.u_counters.g_counter[2].u_count.copy_b_reg = report_value[18];
            end
            19: begin
              report_value[19] = u_dut.u_cfg_rad.u_report_upset.copy_c_reg ^ 1'b1;
              force u_dut.u_cfg_rad.u_report_upset.copy_c_reg = report_value[19];
            end
            20: begin
              report_value[20] = u_dut.u_cfg_rad.u_region_upset.copy_a_reg ^ 1'b1;
              force u_dut.u_cfg_rad.u_region_upset.copy_a_reg = report_value[20];
            end
            21: begin
              report_value[21] = !u_dut.u_reset_sync.chain_a_meta_reg;
              force u_dut.u_reset_sync.chain_a_meta_reg = report_value[21][0];
            end
            default: begin
              report_value[22] = !u_dut.u_reset_sync.settle_b_first_reg;
              force u_dut.u_reset_sync.settle_b_first_reg = report_value[22][0];
            end
          endcase
        end
        #0.8;
        foreach (cells[i]) begin
          case (cells[i])
            0: release u_dut.u_cfg_rad.u_active.u_align.g_bit[0].u_bit.copy_b_reg;
            1: release u_dut.u_cfg_rad.u_active.u_pack.g_bit[5].u_bit.copy_c_reg;
            2: release u_dut.u_cfg_rad.u_regs.u_settings.g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_a_reg;
            3: release u_dut.u_cfg_rad.u_regs.u_gain.g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_b_reg;
            4: release u_dut.u_time_base.u_orbit.copy_c_reg;
            5: release u_dut.u_time_base.u_phase.copy_a_reg;
            6: release u_dut.u_time_base.u_locked.copy_b_reg;
            7: release u_dut.u_reset_sync.chain_b_sync_reg;
            8: release u_dut.u_reset_sync.chain_c_meta_reg;
            9: release u_dut.u_reset_sync.settle_a_second_reg;
            10: release u_dut.u_link_aligner.g_link[0].u_lock.u_lock_flag.copy_a_reg;
            11: release u_dut.u_link_aligner.g_link[6].u_lock.u_run_counts.copy_b_reg;
            12: release u_dut.u_link_aligner.g_link[11].u_lock.u_lock_offset.copy_c_reg;
            13: release u_dut.u_link_aligner.g_link[3].u_lock.u_loss_count.copy_a_reg;
            14: release u_dut.u_payload_buffer.u_head.copy_a_reg;
            15: release u_dut.u_packer.u_train_left.copy_b_reg;
            16: release u_dut.u_cfg_rad.u_i2c.u_state.copy_c_reg;
            17: release u_dut.u_cfg_rad.u_commit.u_armed.copy_a_reg;
            18: release u_dut.u_cfg_rad.u_counters.g_counter[2].u_count.copy_b_reg;
            19: release u_dut.u_cfg_rad.u_report_upset.copy_c_reg;
            20: release u_dut.u_cfg_rad.u_region_upset.copy_a_reg;
            21: release u_dut.u_reset_sync.chain_a_meta_reg;
            default: release u_dut.u_reset_sync.settle_b_first_reg;
          endcase
        end
        report_flips_done += cells.size();
      end
    end

    // A late chain: its first flop is held at 0 through the edge that first
    // samples rst_n high, and released before the next edge, which then
    // loads the held 0 into the chain's second flop.
    always @(negedge clk) begin
      int chain;
      if (late_chain_plan.exists(cycle)) begin
        chain = late_chain_plan[cycle];
        #0.1;
        case (chain)
          0: force u_dut.u_reset_sync.chain_a_meta_reg = 1'b0;
          1: force u_dut.u_reset_sync.chain_b_meta_reg = 1'b0;
          default: force u_dut.u_reset_sync.chain_c_meta_reg = 1'b0;
        endcase
        @(negedge clk);
        #0.9;
        case (chain)
          0: release u_dut.u_reset_sync.chain_a_meta_reg;
          1: release u_dut.u_reset_sync.chain_b_meta_reg;
          default: release u_dut.u_reset_sync.chain_c_meta_reg;
        endcase
        late_chains_done++;
      end
    end

`include "mt_conc_record_flips.svh"

    // Output register flips. The register takes the inverted bits just after
    // the rising edge that starts the planned cycle. The force ends a cycle
    // later, and the register keeps the flipped value until the next frame
    // loads, as a variable does after a release. A flip after the frame's
    // first cycle moves m_link_data without m_link_strobe, so the port
    // checker is off for the one edge that sees the move.
    logic [MAX_LINKS*32-1:0] output_flipped;

    always @(posedge clk) begin
      #0.1;
      if (output_flip_plan.exists(cycle)) begin
        if (m_link_strobe !== 1'b1) $assertoff(0, u_port_checker);
        output_flipped = u_dut.u_packer.link_data_reg ^ output_flip_plan[cycle][MAX_LINKS*32-1:0];
        force u_dut.u_packer.link_data_reg = output_flipped;
        output_flips_done++;
      end else if (output_flip_plan.exists(cycle - 1)) begin
        release u_dut.u_packer.link_data_reg;
        $asserton(0, u_port_checker);
      end
    end
`endif
  end else begin : g_no_dut
    assign m_link_data   = '0;
    assign m_link_strobe = 1'b0;
    assign i2c_sda_oe    = 1'b0;
  end

  // Test state
  string       test_name;
  int unsigned seed;
  tb_rng       rng;
  mt_tb_config shadow;
  mt_tb_config active;

  // Direct checks on the frames, next to the scoreboard
  longint latency_from = -1;
  int     latency_min;
  int     latency_max;
  int     latency_count;
  longint zero_from = -1;
  longint zero_until = -1;
  int     zero_frames = 0;
  longint sum_from = -1;
  longint sum_until = -1;
  int     sum_code_expected;
  int     sum_frames = 0;

  function automatic void latency_reset();
    latency_min   = 1 << 30;
    latency_max   = -1;
    latency_count = 0;
  endfunction

  function automatic void direct_checks(bit [FRAME_BITS-1:0] frame);
    int     tag;
    longint strobe_cycle;
    int flags;
    if (latency_from >= 0 && cycle >= latency_from && active.field_enable[`MT_FIELD_TAG]) begin
      tag = active.field_value(frame, `MT_FIELD_TAG);
      strobe_cycle = u_source.clean_strobe(tag);
      if (strobe_cycle >= 0 && cycle - strobe_cycle < 2 * L) begin
        if (cycle - strobe_cycle < latency_min) latency_min = cycle - strobe_cycle;
        if (cycle - strobe_cycle > latency_max) latency_max = cycle - strobe_cycle;
        latency_count++;
      end
    end
    if (zero_from >= 0 && cycle >= zero_from && cycle < zero_until) begin
      flags = active.field_value(frame, `MT_FIELD_FLAGS);
      if (active.field_enable[`MT_FIELD_FLAGS] && flags[`MT_FLAG_ZERO_SUM] != 1'b1)
        tb_log.error($sformatf("zero-sum flag clear in the frame at cycle %0d", cycle));
      if (active.field_enable[`MT_FIELD_SUM] && active.field_value(frame, `MT_FIELD_SUM) != 0)
        tb_log.error($sformatf("module sum not zero in the frame at cycle %0d", cycle));
      if (!active.payload_zero(frame))
        tb_log.error($sformatf("latents not zero in the frame at cycle %0d", cycle));
      zero_frames++;
    end
    if (sum_from >= 0 && cycle >= sum_from && cycle < sum_until && active.field_enable[`MT_FIELD_SUM]) begin
      if (active.field_value(frame, `MT_FIELD_SUM) != sum_code_expected)
        tb_log.error($sformatf("module sum code at cycle %0d: expected %02h, got %02h", cycle, sum_code_expected,
                               active.field_value(frame, `MT_FIELD_SUM)));
      sum_frames++;
    end
  endfunction

  // Back-end CRC monitor. It reads the frames as the link carries them, with
  // its own CRC and the table that the tests committed. The back end takes a
  // frame over its whole slot, so every value that m_link_data shows from the
  // strobe to the end of the slot is checked. A test learns the table of a
  // commit's first frame only after that frame has left, so every frame
  // waits CRC_LAG cycles before its check.
  localparam longint CRC_LAG = 200 * SLOT;

  longint              crc_table_from[$];
  mt_tb_config         crc_table_of[$];
  longint              crc_wait_at[$];
  bit [FRAME_BITS-1:0] crc_wait_frame[$];
  bit [FRAME_BITS-1:0] crc_later[longint][$];
  longint              crc_checked_until = -1;
  longint              crc_open_at = -1;
  bit [FRAME_BITS-1:0] crc_open_frame;

  // Frames that a test spoils after the CRC stage, by the cycle of their
  // strobe: their CRC must fail in some cycle of the slot
  bit                  crc_spoiled[longint];

  // Counts of the frames checked: by OUT_LINKS and half word, by start, by
  // MODE, and the record frames of modes 6 and 7
  int                  crc_frames = 0;
  int                  crc_frames_low = 0;
  int                  crc_frames_high = 0;
  int                  crc_frames_by[15][2];
  int                  crc_frames_at[int];
  int                  crc_frames_in_mode[8];
  int                  crc_record_frames[8];
  int                  crc_training_frames = 0;
  int                  crc_disabled_frames = 0;
  int                  crc_masked_frames = 0;
  int                  crc_spoiled_frames = 0;

  // The frames from cycle `from` on are formed under `layout`. A later entry
  // that starts at or after `from` is dropped, since a reset or a new commit
  // has taken its place.
  function automatic void crc_table(longint from, mt_tb_config layout);
    mt_tb_config copy;
    if (from <= crc_checked_until)
      $fatal(1, "table of the frames from cycle %0d given after the frame of cycle %0d was checked", from,
             crc_checked_until);
    while (crc_table_from.size() > 0 && crc_table_from[$] >= from) begin
      void'(crc_table_from.pop_back());
      void'(crc_table_of.pop_back());
    end
    copy = new();
    copy.copy_from(layout);
    crc_table_from.push_back(from);
    crc_table_of.push_back(copy);
  endfunction

  // A block reset returns every table to its reset value, from the cycle in
  // which rst_n falls
  always @(negedge rst_n) begin
    mt_tb_config reset_table;
    reset_table = new();
    crc_table(cycle, reset_table);
  end

  function automatic bit crc_holds(bit [FRAME_BITS-1:0] frame, mt_tb_config layout);
    return crc_field(frame, layout.field_start[`MT_FIELD_CRC]) ==
           frame_crc(frame, layout.out_links, layout.field_start[`MT_FIELD_CRC]);
  endfunction

  function automatic void crc_check(longint at, bit [FRAME_BITS-1:0] frame);
    mt_tb_config         layout;
    bit [FRAME_BITS-1:0] versions[$];
    bit                  training;
    bit                  spoiled;
    int                  start;
    int                  failing;
    crc_checked_until = at;
    while (crc_table_from.size() > 1 && crc_table_from[1] <= at) begin
      void'(crc_table_from.pop_front());
      void'(crc_table_of.pop_front());
    end
    layout = crc_table_of[0];
    versions.push_back(frame);
    if (crc_later.exists(at)) begin
      foreach (crc_later[at][i]) versions.push_back(crc_later[at][i]);
      crc_later.delete(at);
    end
    report_judge(at, frame, layout);
    spoiled = crc_spoiled.exists(at);
    crc_spoiled.delete(at);
    if (scoreboard_mask.exists(at) && !spoiled) begin
      crc_masked_frames++;
      return;
    end
    if (versions.size() > 1 && !spoiled)
      tb_log.error($sformatf("m_link_data changes %0d times inside the slot of the frame at cycle %0d (crossing %0d)",
                             versions.size() - 1, at, u_source.crossing_at(at - L)));

    // Every enabled link of a training frame holds TRAIN_WORD, CRC bits included
    training = 1'b1;
    for (int k = 0; k < layout.out_links; k++) if (frame[32*k+:32] != layout.train_word) training = 1'b0;
    if (training && !spoiled) begin
      crc_training_frames++;
      return;
    end
    if (!layout.field_enable[`MT_FIELD_CRC]) begin
      crc_disabled_frames++;
      if (spoiled) tb_log.error($sformatf("frame at cycle %0d is planned spoiled, but its table has no CRC", at));
      return;
    end

    start = layout.field_start[`MT_FIELD_CRC];
    failing = 0;
    foreach (versions[i]) if (!crc_holds(versions[i], layout)) failing++;
    if (spoiled) begin
      crc_spoiled_frames++;
      if (failing == 0)
        tb_log.error($sformatf("frame at cycle %0d was spoiled after its CRC was formed, but its CRC %04h still holds",
                               at, crc_field(frame, start)));
      return;
    end
    crc_frames++;
    if (start % `MT_LINK_W == 0) crc_frames_low++;
    else crc_frames_high++;
    crc_frames_by[layout.out_links][(start % `MT_LINK_W) / CRC_ALIGN]++;
    crc_frames_at[start] = crc_frames_at.exists(start) ? crc_frames_at[start] + 1 : 1;
    crc_frames_in_mode[layout.mode]++;
    if (is_automatic(layout.mode) && layout.field_enable[`MT_FIELD_MODE] &&
        layout.field_value(frame, `MT_FIELD_MODE) == `MT_FRAME_MODE_RECORD)
      crc_record_frames[layout.mode]++;
    foreach (versions[i])
      if (!crc_holds(versions[i], layout)) begin
        tb_log.error($sformatf("frame CRC at cycle %0d (crossing %0d): the field at bit %0d of %0d links holds %04h, the frame gives %04h",
                               at, u_source.crossing_at(at - L), start, layout.out_links, crc_field(versions[i], start),
                               frame_crc(versions[i], layout.out_links, start)));
        break;
      end
  endfunction

  // Frames still waiting at the end of the run, and the monitor's counts
  function automatic void crc_finish();
    longint at;
    while (crc_wait_at.size() > 0) begin
      crc_check(crc_wait_at.pop_front(), crc_wait_frame.pop_front());
    end
    if (crc_spoiled.first(at)) tb_log.error($sformatf("planned spoiled frame at cycle %0d never came", at));
    if (report_expected.first(at)) tb_log.error($sformatf("upset report of the frame at cycle %0d never judged", at));
    $display("frame CRC: %0d data frames checked (%0d in a low half word, %0d in a high one), %0d training frames, %0d with the field disabled, %0d spoiled as planned, %0d left to the test",
             crc_frames, crc_frames_low, crc_frames_high, crc_training_frames, crc_disabled_frames, crc_spoiled_frames,
             crc_masked_frames);
  endfunction

  // Scoreboard: every cycle of pass B. The outputs are left unchecked from the
  // cycle rst_n falls in to the last cycle of the synchronizer's release,
  // since the specification gives no output values for that time.
  longint reset_from = 0;
  longint reset_to = 0;

  // Upset records, written by pass A and compared by pass B like any other.
  // The counter upsets flip configuration cells and the orbit counter.
  always @(negedge clk) begin
    bit [`MT_REPORT_W-1:0] regions;
    if (tb_log != null) begin
      regions = report_record_plan.exists(cycle) ? report_record_plan[cycle] : '0;
      if (upset_plan.exists(cycle))
        regions[(upset_plan[cycle] == UPSET_CONTROL) ? `MT_REPORT_TIME : `MT_REPORT_CONFIG] = 1'b1;
      for (int region = 0; region < `MT_REPORT_W; region++)
        if (regions[region]) tb_log.stim($sformatf("upset %0d %0d", cycle, region));
      if (report_chain_plan.exists(cycle)) tb_log.stim($sformatf("upset %0d %0d chain", cycle, `MT_REPORT_TIME));
      if (record_map_plan.exists(cycle)) tb_log.stim($sformatf("record_map %0d %0d", cycle, record_map_plan[cycle]));
    end
  end

  // Upset report check. Every data frame gets the regions that the plan puts
  // in its window, from six cycles after the previous data frame's strobe
  // to seven cycles before its own. The test names the training frames,
  // whose windows go to the next data frame. The frame is judged later, by
  // the CRC monitor's table of that frame, since a commit's table is known
  // only after its first frame.
  function automatic bit [`MT_REPORT_W-1:0] report_window(longint from, longint to);
    bit [`MT_REPORT_W-1:0] regions;
    regions = '0;
    foreach (report_upset_plan[at]) if (at >= from && at <= to) regions |= report_upset_plan[at];
    return regions;
  endfunction

  function automatic void report_frame(longint at);
    if (at > reset_to && report_window_from < reset_to + 2) begin
      report_window_from = reset_to + 2;
      report_first_frame[at] = 1'b1;
    end
    if (report_training.exists(at)) return;
    if (report_check_on) report_expected[at] = report_window(report_window_from, at - 7);
    report_window_from = at - 6;
  endfunction

  function automatic void report_judge(longint at, bit [FRAME_BITS-1:0] frame, mt_tb_config layout);
    bit [`MT_REPORT_W-1:0] expected;
    bit [`MT_REPORT_W-1:0] got;
    if (!report_expected.exists(at)) return;
    expected = report_expected[at];
    report_expected.delete(at);
    if (!layout.field_enable[`MT_FIELD_REPORT]) return;
    got = `MT_REPORT_W'(layout.field_value(frame, `MT_FIELD_REPORT));
    report_frames++;
    if (expected != 0) report_frames_set++;
    if (report_first_frame.exists(at)) report_first_frames_judged++;
    for (int region = 0; region < `MT_REPORT_W; region++) if (got[region]) report_region_frames[region]++;
    if (got != expected)
      tb_log.error($sformatf("upset report of the frame at cycle %0d (crossing %0d): expected %h, got %h", at,
                             u_source.crossing_at(at - L), expected, got));
  endfunction

  always @(negedge clk) begin
    bit [FRAME_BITS-1:0] frame;
    bit                  in_reset;
    if (WITH_DUT != 0 && tb_log != null) begin
      frame = '0;
      frame[MAX_LINKS*32-1:0] = m_link_data;
      in_reset = cycle >= reset_from && cycle <= reset_to + 1;
      if (scoreboard_mask.exists(cycle)) frame = (frame & ~scoreboard_mask[cycle]) | scoreboard_fill[cycle];
      tb_log.check_cycle(cycle, m_link_strobe, frame, u_source.crossing_at(cycle - L), in_reset);
      if (m_link_strobe === 1'b1 && !in_reset) begin
        direct_checks(frame);
        report_frame(cycle);
      end

      // The frame on the link until the end of its slot or the next strobe
      frame = '0;
      frame[MAX_LINKS*32-1:0] = m_link_data;
      if (in_reset || m_link_strobe !== 1'b1 && cycle >= crc_open_at + SLOT) begin
        crc_open_at = -1;
      end else if (m_link_strobe === 1'b1) begin
        crc_wait_at.push_back(cycle);
        crc_wait_frame.push_back(frame);
        crc_open_at = cycle;
        crc_open_frame = frame;
      end else if (crc_open_at >= 0 && frame != crc_open_frame) begin
        crc_later[crc_open_at].push_back(frame);
        crc_open_frame = frame;
      end
      while (crc_wait_at.size() > 0 && crc_wait_at[0] + CRC_LAG <= cycle)
        crc_check(crc_wait_at.pop_front(), crc_wait_frame.pop_front());
    end
  end

  // Target timing, in the tests that ask for it: i2c_sda_oe moves only in
  // the 8 cycles after SCL falls, and never while SCL is high. A change seen
  // in cycle c left the flop at the edge that started c, so it is judged by
  // the bus as it was in cycle c - 1, taken at that edge.
  logic   sda_oe_seen = 1'b0;
  int     sda_oe_changes = 0;
  bit     scl_before = 1'b1;
  longint scl_fell_before = -1;

  always @(posedge clk) begin
    scl_before      <= u_i2c.scl_level;
    scl_fell_before <= u_i2c.scl_fell;
  end

  always @(negedge clk) begin
    if (WITH_DUT != 0 && tb_log != null && u_i2c.watch_target && rst_n === 1'b1 && cycle > reset_to + 1 &&
        i2c_sda_oe !== sda_oe_seen) begin
      sda_oe_changes++;
      if (scl_before)
        tb_log.error($sformatf("i2c_sda_oe changed to %b in cycle %0d, while SCL is high", i2c_sda_oe, cycle));
      else if (cycle > scl_fell_before + 8)
        tb_log.error($sformatf("i2c_sda_oe changed to %b in cycle %0d, %0d cycles after SCL fell", i2c_sda_oe,
                               cycle, cycle - scl_fell_before));
    end
    sda_oe_seen = i2c_sda_oe;
  end

  // Energy code of the module sum (5-bit exponent)
  function automatic int sum_code(longint sum);
    int lead;
    if (sum < 8) return int'(sum);
    lead = 0;
    for (int b = 0; b < 40; b++) if (sum[b]) lead = b;
    return ((lead - 2) << 3) | int'((sum >> (lead - 3)) - 8);
  endfunction

  `include "mt_conc_tests.svh"

  mt_conc_tests tests;

  initial begin
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    begin
      string path;
      tb_log = new(test_name, seed, WITH_DUT != 0, MAX_LINKS);
      tb_log.stop_at_first = $test$plusargs("stop_at_first_error");
      if (!$value$plusargs("stim=%s", path)) path = "stim.txt";
      if (!tb_log.open_stimulus(path)) $fatal(1, "cannot open the stimulus file %s", path);
      if (WITH_DUT != 0) begin
        if (!$value$plusargs("expected=%s", path)) path = "expected.txt";
        if (!tb_log.load_expected(path)) $fatal(1, "cannot read the expected file %s", path);
      end
    end
    rng = new(seed, 1);
    shadow = new();
    active = new();
    crc_table(0, active);
    begin
      string problem;
      problem = crc_self_test();
      if (problem != "") $fatal(1, "frame CRC of the testbench: %s", problem);
    end
    latency_reset();
    i2c_addr = 3'(rng.range(0, 7));
    u_source.init(seed);
    u_i2c.init(seed, i2c_addr, WITH_DUT != 0);
    $display("test %s, seed %0d, MAX_LINKS %0d, ACC_W %0d, BUF_DEPTH %0d, %s", test_name, seed, MAX_LINKS,
             ACC_W, BUF_DEPTH, (WITH_DUT != 0) ? "pass B (block and scoreboard)" : "pass A (stimulus)");
    tests = new();
    fork
      begin
        while (cycle < limit) @(negedge clk);
        $fatal(1, "test %s did not finish within %0d cycles", test_name, limit);
      end
    join_none
    @(negedge clk);
    tb_log.stim($sformatf("param MAX_LINKS %0d", MAX_LINKS));
    tb_log.stim($sformatf("param ACC_W %0d", ACC_W));
    tb_log.stim($sformatf("param BUF_DEPTH %0d", BUF_DEPTH));
    tests.run_test(test_name);
    tests.end_run();
  end

endmodule
