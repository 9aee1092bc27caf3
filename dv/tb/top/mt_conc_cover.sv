// Functional cover points of the top level, bound into mt_conc
`include "mt_defs.vh"

module mt_conc_cover #(
    parameter int MAX_LINKS = 13
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   m_link_strobe,
    input logic [       MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    input logic [                   `MT_L:0]      tok_valid,
    input logic [         `MT_MODE_W-1:0]         cfg_mode,
    input logic [           `MT_LW_W-1:0]         cfg_latent_width,
    input logic [         `MT_BC_N_W-1:0]         cfg_bc_n,
    input logic [                    3:0]         cfg_out_links,
    input logic [`MT_FIELDS*`MT_START_W-1:0]      cfg_field_start,
    input logic [         `MT_FIELDS-1:0]         cfg_field_enable,
    input logic [         `MT_START_W-1:0]        cfg_payload_cap,
    input logic [       `MT_IN_LINKS-1:0]         link_locked,
    input logic                                   align_restart,
    input logic                                   strobe_missing,
    input logic                                   strobe_off,
    input logic                                   strobe_seen_zero,
    input logic                                   relock,
    input logic                                   relock_early,
    input logic                                   fcmd_take,
    input logic [         `MT_FCMD_W-1:0]         fast_cmd,
    input logic                                   cut_step,
    input logic                                   append,
    input logic                                   cut_short,
    input logic [    `MT_REC_COUNT_W-1:0]         fit_count,
    input logic                                   buf_discard,
    input logic [         `MT_MODE_W-1:0]         shadow_mode,
    input logic                                   pack_train,
    input logic                                   frame_training,
    input logic [    `MT_REC_COUNT_W-1:0]         occupancy,
    input logic [    `MT_REC_EMPTY_W-1:0]         record_head,
    input logic [        `MT_START_W-1:0]         record_length,
    input logic [         `MT_MODE_W-1:0]         buf_mode,
    input logic                                   commit_fire,
    input logic                                   commit_reject_check,
    input logic                                   commit_arm,
    input logic                                   commit_target_bad,
    input logic                                   commit_cancel,
    input logic                                   commit_armed,
    input logic                                   write_valid,
    input logic                                   window_hold,
    input logic                                   read_take,
    input logic [                    2:0]         i2c_state,
    input logic [                    2:0]         i2c_state_next,
    input logic [                    3:0]         i2c_count,
    input logic                                   i2c_scl_rise,
    input logic [         `MT_COUNTERS-1:0]       counter_event,
    input logic [   `MT_FRAME_COUNTERS-1:0]       frame_event,
    input logic [        `MT_REPORT_W-1:0]        report_acc,
    input logic                                   i2c_scl,
    input logic                                   i2c_sda,
    input logic [                    2:0]         i2c_addr
);
  import mt_tb_pkg::*;

  localparam int LINK_W = `MT_LINK_W;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int MAP_LSB = `MT_CNUM_W + `MT_REC_COUNT_W + 3;
  localparam int COUNTER_UPSET_CONFIG = 4;
  localparam int COUNTER_UPSET_CONTROL = 5;
  localparam logic [2:0] I2C_ADDRESS_STATE = 3'd1;
  localparam logic [2:0] I2C_IDLE_STATE = 3'd0;
  localparam logic [3:0] I2C_LAST_BIT = 4'd7;
  // The payload's width is P, which field_end takes from the table
  localparam int FIELD_WIDTH[`MT_FIELDS] = '{
      `MT_HEADER_W,
      `MT_CNUM_W,
      `MT_MODE_W,
      `MT_FLAGS_W,
      `MT_SCODE_W,
      `MT_POINTER_W,
      0,
      `MT_CRC_W,
      `MT_REPORT_W
  };
  localparam int CRC_START_LSB = `MT_FIELD_CRC * `MT_START_W;
  localparam int HALF_WORD_BIT = 4;
  localparam int REPORT_START_LSB = `MT_FIELD_REPORT * `MT_START_W;

  function automatic int change(int from, int to);
    return from * 8 + to;
  endfunction

  // Frames
  covergroup cg_frame_mode with function sample (int mode);
    mode: coverpoint mode {
      bins encoder = {`MT_MODE_ENCODER};
      bins threshold_sum = {`MT_MODE_THRESHOLD};
      bins best_choice = {`MT_MODE_BEST_CHOICE};
      bins super_cell = {`MT_MODE_STC};
      bins repeater = {`MT_MODE_REPEATER};
      bins encoder_b = {`MT_MODE_ENCODER_B};
      bins auto = {`MT_MODE_AUTO};
      bins auto_b = {`MT_MODE_AUTO_B};
    }
  endgroup

  covergroup cg_mode_change with function sample (int from_to);
    mode_change: coverpoint from_to {
      bins encoder_to_threshold_sum = {'o01};
      bins encoder_to_best_choice = {'o02};
      bins encoder_to_super_cell = {'o03};
      bins encoder_to_repeater = {'o04};
      bins threshold_sum_to_encoder = {'o10};
      bins threshold_sum_to_best_choice = {'o12};
      bins threshold_sum_to_super_cell = {'o13};
      bins threshold_sum_to_repeater = {'o14};
      bins best_choice_to_encoder = {'o20};
      bins best_choice_to_threshold_sum = {'o21};
      bins best_choice_to_super_cell = {'o23};
      bins best_choice_to_repeater = {'o24};
      bins super_cell_to_encoder = {'o30};
      bins super_cell_to_threshold_sum = {'o31};
      bins super_cell_to_best_choice = {'o32};
      bins super_cell_to_repeater = {'o34};
      bins repeater_to_encoder = {'o40};
      bins repeater_to_threshold_sum = {'o41};
      bins repeater_to_best_choice = {'o42};
      bins repeater_to_super_cell = {'o43};
      bins encoder_to_encoder_b = {'o05};
      bins encoder_b_to_encoder = {'o50};
      bins threshold_sum_to_encoder_b = {'o15};
      bins encoder_b_to_threshold_sum = {'o51};
      bins best_choice_to_encoder_b = {'o25};
      bins encoder_b_to_best_choice = {'o52};
      bins super_cell_to_encoder_b = {'o35};
      bins encoder_b_to_super_cell = {'o53};
      bins repeater_to_encoder_b = {'o45};
      bins encoder_b_to_repeater = {'o54};
      bins encoder_to_auto = {'o06};
      bins auto_to_encoder = {'o60};
      bins threshold_sum_to_auto = {'o16};
      bins auto_to_threshold_sum = {'o61};
      bins best_choice_to_auto = {'o26};
      bins auto_to_best_choice = {'o62};
      bins super_cell_to_auto = {'o36};
      bins auto_to_super_cell = {'o63};
      bins repeater_to_auto = {'o46};
      bins auto_to_repeater = {'o64};
      bins encoder_b_to_auto = {'o56};
      bins auto_to_encoder_b = {'o65};
      bins encoder_to_auto_b = {'o07};
      bins auto_b_to_encoder = {'o70};
      bins threshold_sum_to_auto_b = {'o17};
      bins auto_b_to_threshold_sum = {'o71};
      bins best_choice_to_auto_b = {'o27};
      bins auto_b_to_best_choice = {'o72};
      bins super_cell_to_auto_b = {'o37};
      bins auto_b_to_super_cell = {'o73};
      bins repeater_to_auto_b = {'o47};
      bins auto_b_to_repeater = {'o74};
      bins encoder_b_to_auto_b = {'o57};
      bins auto_b_to_encoder_b = {'o75};
      bins auto_to_auto_b = {'o67};
      bins auto_b_to_auto = {'o76};
    }
  endgroup

  // Frames of the automatic modes, by the payload their mode field names
  covergroup cg_auto_frame with function sample (int mode, bit record);
    record_frame: coverpoint mode iff (record) {
      bins auto = {`MT_MODE_AUTO};
      bins auto_b = {`MT_MODE_AUTO_B};
    }
    latents_frame: coverpoint mode iff (!record) {
      bins auto = {`MT_MODE_AUTO};
      bins auto_b = {`MT_MODE_AUTO_B};
    }
  endgroup

  typedef enum int {
    OCCUPANCY_BELOW_LIMIT,
    OCCUPANCY_AT_LIMIT,
    OCCUPANCY_ABOVE_LIMIT
  } limit_event_e;

  covergroup cg_auto_limit with function sample (limit_event_e event_kind);
    occupancy: coverpoint event_kind {
      bins limit_minus_one = {OCCUPANCY_BELOW_LIMIT};
      bins limit = {OCCUPANCY_AT_LIMIT};
      bins limit_plus_one = {OCCUPANCY_ABOVE_LIMIT};
    }
  endgroup

  // Record frames of the automatic modes whose record must come out cut to no cells
  typedef enum int {
    RECORD_DISAGREES,
    RECORD_ABOVE_P
  } record_upset_e;

  covergroup cg_auto_upset with function sample (record_upset_e event_kind);
    record_upset: coverpoint event_kind {
      bins count_and_length_disagree = {RECORD_DISAGREES};
      bins longer_than_p = {RECORD_ABOVE_P};
    }
  endgroup

  covergroup cg_field with function sample (int kind, bit top_edge);
    enabled: coverpoint kind {bins kind[] = {[0 : `MT_FIELDS - 1]};}
    at_top_edge: coverpoint kind iff (top_edge) {bins kind[] = {[0 : `MT_FIELDS - 1]};}
  endgroup

  // Frame CRC of data frames: its half word at every link count, and the field disabled
  covergroup cg_crc with function sample (bit enabled, bit high_half, int out_links);
    low_half: coverpoint out_links iff (enabled && !high_half) {bins links[] = {[1 : MAX_LINKS]};}
    high_half: coverpoint out_links iff (enabled && high_half) {bins links[] = {[1 : MAX_LINKS]};}
    field: coverpoint enabled {bins disabled = {1'b0};}
  endgroup

  // Upset report of data frames: each region's bit, two regions in one
  // frame, and a region held over training frames
  typedef enum int {
    REPORT_CONFIG,
    REPORT_TIME,
    REPORT_ALIGN,
    REPORT_CONTROL,
    REPORT_TWO_REGIONS,
    REPORT_AFTER_TRAINING
  } report_event_e;

  covergroup cg_report with function sample (report_event_e event_kind);
    report: coverpoint event_kind {
      bins configuration = {REPORT_CONFIG};
      bins time_base = {REPORT_TIME};
      bins link_aligner = {REPORT_ALIGN};
      bins control = {REPORT_CONTROL};
      bins two_regions = {REPORT_TWO_REGIONS};
      bins across_training = {REPORT_AFTER_TRAINING};
    }
  endgroup

  covergroup cg_table with function sample (int out_links, int mode, int latent_width, int bc_n);
    out_links: coverpoint out_links {
      bins one = {1};
      bins max_links = {MAX_LINKS};
    }
    latent_width: coverpoint latent_width iff (mode == `MT_MODE_ENCODER) {
      bins width[] = {[`MT_LW_MIN : `MT_LW_MAX]};
    }
    bc_n: coverpoint bc_n iff (mode == `MT_MODE_BEST_CHOICE) {
      bins one = {`MT_BC_N_MIN};
      bins sixteen = {`MT_BC_N_MAX};
    }
  endgroup

  // Time base
  typedef enum int {
    STROBE_MISSING,
    STROBE_OFF_PHASE,
    STROBE_DOUBLED,
    RELOCK_LATE,
    RELOCK_EARLY
  } strobe_event_e;

  covergroup cg_strobe with function sample (strobe_event_e event_kind);
    strobe: coverpoint event_kind {
      bins missing = {STROBE_MISSING};
      bins off_phase = {STROBE_OFF_PHASE};
      bins doubled = {STROBE_DOUBLED};
      bins relock_late = {RELOCK_LATE};
      bins relock_early = {RELOCK_EARLY};
    }
  endgroup

  covergroup cg_fast_command with function sample (logic [`MT_FCMD_W-1:0] command);
    fast_command: coverpoint command {
      bins idle = {`MT_FCMD_IDLE};
      bins crossing_reset = {`MT_FCMD_CROSSING_RESET};
      bins orbit_reset = {`MT_FCMD_ORBIT_RESET};
      bins input_link_reset = {`MT_FCMD_IN_LINK_RESET};
      bins output_link_reset = {`MT_FCMD_OUT_LINK_RESET};
      bins invalid = default;
    }
  endgroup

  // Link lock and loss
  covergroup cg_link with function sample (int link, bit lock);
    lock: coverpoint link iff (lock) {bins link[] = {[0 : `MT_IN_LINKS - 1]};}
    loss: coverpoint link iff (!lock) {bins link[] = {[0 : `MT_IN_LINKS - 1]};}
  endgroup

  // Payload buffer
  typedef enum int {
    RECORD_CUT,
    BUFFER_FULL,
    DISCARD_LEAVE,
    DISCARD_TABLE,
    DISCARD_TRAINING
  } buffer_event_e;

  covergroup cg_buffer with function sample (buffer_event_e event_kind);
    buffer: coverpoint event_kind {
      bins record_cut = {RECORD_CUT};
      bins full = {BUFFER_FULL};
      bins discard_leave_mode = {DISCARD_LEAVE};
      bins discard_table_change = {DISCARD_TABLE};
      bins discard_output_link_reset = {DISCARD_TRAINING};
    }
  endgroup

  // Configuration unit
  typedef enum int {
    COMMIT_ACCEPTED,
    COMMIT_REJECTED_TARGET,
    COMMIT_REJECTED_CHECK,
    COMMIT_CANCELLED,
    WRITE_HELD,
    I2C_WRITE,
    I2C_READ,
    I2C_REFUSED,
    UPSET_CONFIG_COUNTED,
    UPSET_CONTROL_COUNTED
  } config_event_e;

  covergroup cg_config with function sample (config_event_e event_kind);
    config_event: coverpoint event_kind {
      bins commit_accepted = {COMMIT_ACCEPTED};
      bins commit_rejected_target = {COMMIT_REJECTED_TARGET};
      bins commit_rejected_check = {COMMIT_REJECTED_CHECK};
      bins commit_cancelled = {COMMIT_CANCELLED};
      bins write_held_in_window = {WRITE_HELD};
      bins i2c_write = {I2C_WRITE};
      bins i2c_read = {I2C_READ};
      bins i2c_refused = {I2C_REFUSED};
      bins upset_config_counted = {UPSET_CONFIG_COUNTED};
      bins upset_control_counted = {UPSET_CONTROL_COUNTED};
    }
  endgroup

  cg_frame_mode   frame_mode_cover = new();
  cg_mode_change  mode_change_cover = new();
  cg_field        field_cover = new();
  cg_table        table_cover = new();
  cg_crc          crc_cover = new();
  cg_strobe       strobe_cover = new();
  cg_fast_command fast_command_cover = new();
  cg_link         link_cover = new();
  cg_buffer       buffer_cover = new();
  cg_config       config_cover = new();
  cg_auto_frame   auto_frame_cover = new();
  cg_auto_limit   auto_limit_cover = new();
  cg_auto_upset   auto_upset_cover = new();
  cg_report       report_cover = new();

  // Sampling
  logic [`MT_MODE_W-1:0] last_mode;
  logic                  last_mode_valid;
  logic [`MT_IN_LINKS-1:0] locked_before;
  int                    since_restart;

  function automatic int field_end(int kind);
    int width;
    width = (kind == `MT_FIELD_PAYLOAD) ? int'(cfg_payload_cap) : FIELD_WIDTH[kind];
    return int'(cfg_field_start[kind*`MT_START_W+:`MT_START_W]) + width;
  endfunction

  function automatic logic [`MT_REPORT_W-1:0] frame_report_field();
    int start;
    logic [`MT_REPORT_W-1:0] value;
    start = int'(cfg_field_start[REPORT_START_LSB+:`MT_START_W]);
    value = '0;
    for (int b = 0; b < `MT_REPORT_W; b++) if (start + b < MAX_LINKS * LINK_W) value[b] = m_link_data[start+b];
    return value;
  endfunction

  function automatic int frame_mode_field();
    int start;
    int value;
    start = int'(cfg_field_start[`MT_FIELD_MODE*`MT_START_W+:`MT_START_W]);
    value = 0;
    for (int b = 0; b < `MT_MODE_W; b++) if (start + b < MAX_LINKS * LINK_W) value[b] = m_link_data[start+b];
    return value;
  endfunction

  // Choice of the automatic modes. The token's occupancy and record are
  // taken where the choice reads them, and judged with the frame's mode field.
  logic                       choice_valid;
  logic                       choice_training;
  logic [`MT_REC_COUNT_W-1:0] choice_occupancy;
  logic                       choice_disagrees;
  logic                       choice_above_p;

  // Set when a training frame's token passes its field capture with a region
  // in the report accumulator, which the next data frame must then carry
  logic                       report_held;
  logic [`MT_REPORT_W-1:0]    report_value;

  // The limit is not among the signals we sample, so we take it from the
  // block's own choices: within one configuration, a record of k cells next
  // to latents of k + 1 cells puts the limit at k. Every commit starts a new
  // configuration, and the frames of the tokens in flight at the commit are
  // left out. A set that does not read as one limit gives no limit.
  localparam int SETTLE_CYCLES = 2 * `MT_L;
  localparam int OCCUPANCIES = `MT_CELLS + 1;

  logic [OCCUPANCIES-1:0] record_seen;
  logic [OCCUPANCIES-1:0] latents_seen;
  int                     settle;

  function automatic int choice_limit(logic [OCCUPANCIES-1:0] records, logic [OCCUPANCIES-1:0] latents);
    int most_record;
    int least_latents;
    most_record = -1;
    least_latents = OCCUPANCIES;
    for (int k = 0; k < OCCUPANCIES; k++) begin
      if (records[k]) most_record = k;
      if (latents[OCCUPANCIES-1-k]) least_latents = OCCUPANCIES - 1 - k;
    end
    if (most_record == `MT_CELLS && least_latents == OCCUPANCIES) return `MT_CELLS;
    if (most_record >= 0 && least_latents == most_record + 1) return most_record;
    return -1;
  endfunction

  task automatic sample_limit(logic [OCCUPANCIES-1:0] records, logic [OCCUPANCIES-1:0] latents);
    int limit;
    limit = choice_limit(records, latents);
    if (limit < 0) return;
    if (limit > 0 && records[limit-1]) auto_limit_cover.sample(OCCUPANCY_BELOW_LIMIT);
    if (records[limit]) auto_limit_cover.sample(OCCUPANCY_AT_LIMIT);
    if (limit < `MT_CELLS && latents[limit+1]) auto_limit_cover.sample(OCCUPANCY_ABOVE_LIMIT);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      last_mode_valid <= 1'b0;
      locked_before   <= '0;
      since_restart   <= 0;
      choice_valid    <= 1'b0;
      record_seen     <= '0;
      latents_seen    <= '0;
      settle          <= SETTLE_CYCLES;
      report_held     <= 1'b0;
    end else begin
      // Frames and the table that formed them
      if (m_link_strobe) begin
        frame_mode_cover.sample(int'(cfg_mode));
        if (last_mode_valid && cfg_mode != last_mode && link_locked != '0)
          mode_change_cover.sample(change(int'(last_mode), int'(cfg_mode)));
        last_mode       <= cfg_mode;
        last_mode_valid <= 1'b1;
        for (int kind = 0; kind < `MT_FIELDS; kind++)
          if (cfg_field_enable[kind]) field_cover.sample(kind, field_end(kind) == LINK_W * int'(cfg_out_links));
        table_cover.sample(int'(cfg_out_links), int'(cfg_mode), int'(cfg_latent_width), int'(cfg_bc_n));
        if (choice_training === 1'b0)
          crc_cover.sample(cfg_field_enable[`MT_FIELD_CRC], cfg_field_start[CRC_START_LSB+HALF_WORD_BIT],
                           int'(cfg_out_links));
        if (choice_training === 1'b0 && cfg_field_enable[`MT_FIELD_REPORT]) begin
          report_value = frame_report_field();
          for (int region = 0; region < `MT_REPORT_W; region++)
            if (report_value[region]) report_cover.sample(report_event_e'(region));
          if ($countones(report_value) >= 2) report_cover.sample(REPORT_TWO_REGIONS);
          if (report_held && report_value != '0) report_cover.sample(REPORT_AFTER_TRAINING);
        end
        if (choice_training === 1'b0) report_held <= 1'b0;
      end
      if (tok_valid[`MT_TP_PAYLOAD] && choice_training === 1'b1 && report_acc != '0) report_held <= 1'b1;

      // Automatic modes
      if (tok_valid[`MT_TP_PACK]) choice_training <= frame_training;
      if (tok_valid[`MT_TP_RECORD]) begin
        choice_valid     <= 1'b1;
        choice_occupancy <= occupancy;
        choice_disagrees <= int'(record_length) != `MT_REC_EMPTY_W + `MT_ECODE_W * $countones(
            record_head[MAP_LSB+:`MT_CELLS]
        );
        choice_above_p   <= record_length > cfg_payload_cap;
      end
      settle <= commit_fire ? SETTLE_CYCLES : (settle > 0 ? settle - 1 : 0);
      if (commit_fire) begin
        record_seen  <= '0;
        latents_seen <= '0;
      end
      if (m_link_strobe) choice_valid <= 1'b0;
      if (m_link_strobe && choice_valid && !choice_training &&
          (cfg_mode == `MT_MODE_AUTO || cfg_mode == `MT_MODE_AUTO_B)) begin
        if (frame_mode_field() == int'(`MT_FRAME_MODE_RECORD)) begin
          auto_frame_cover.sample(int'(cfg_mode), 1'b1);
          if (choice_disagrees) auto_upset_cover.sample(RECORD_DISAGREES);
          else if (choice_above_p) auto_upset_cover.sample(RECORD_ABOVE_P);
          if (settle == 0 && !commit_fire && int'(choice_occupancy) < OCCUPANCIES) begin
            record_seen[choice_occupancy] <= 1'b1;
            sample_limit(record_seen | (OCCUPANCIES'(1) << choice_occupancy), latents_seen);
          end
        end else if (frame_mode_field() == int'(cfg_mode == `MT_MODE_AUTO ? `MT_MODE_ENCODER : `MT_MODE_ENCODER_B)) begin
          auto_frame_cover.sample(int'(cfg_mode), 1'b0);
          if (settle == 0 && !commit_fire && int'(choice_occupancy) < OCCUPANCIES) begin
            latents_seen[choice_occupancy] <= 1'b1;
            sample_limit(record_seen, latents_seen | (OCCUPANCIES'(1) << choice_occupancy));
          end
        end
      end

      // Strobe errors and relocks
      if (strobe_missing) strobe_cover.sample(STROBE_MISSING);
      if (strobe_off && !strobe_seen_zero) strobe_cover.sample(STROBE_OFF_PHASE);
      if (strobe_off && strobe_seen_zero) strobe_cover.sample(STROBE_DOUBLED);
      if (relock) strobe_cover.sample(relock_early ? RELOCK_EARLY : RELOCK_LATE);
      if (fcmd_take) fast_command_cover.sample(fast_cmd);

      // A lock dropped by an input link reset is not a loss
      since_restart <= align_restart ? 0 : (since_restart < 2 * SLOT ? since_restart + 1 : since_restart);
      locked_before <= link_locked;
      for (int link = 0; link < `MT_IN_LINKS; link++) begin
        if (link_locked[link] && !locked_before[link]) link_cover.sample(link, 1'b1);
        if (!link_locked[link] && locked_before[link] && since_restart >= 2 * SLOT && !align_restart)
          link_cover.sample(link, 1'b0);
      end

      // Payload buffer. A record cut to no cells at all means the queue left no room beyond an
      // empty record, which we count as a full buffer.
      if (cut_step && append && cut_short) begin
        buffer_cover.sample(RECORD_CUT);
        if (fit_count == '0) buffer_cover.sample(BUFFER_FULL);
      end
      if (buf_discard) buffer_cover.sample(shadow_mode == `MT_MODE_THRESHOLD ? DISCARD_TABLE : DISCARD_LEAVE);
      if (tok_valid[`MT_TP_BUFFER] && pack_train && buf_mode == `MT_MODE_THRESHOLD)
        buffer_cover.sample(DISCARD_TRAINING);

      // Commits, register writes and I2C
      if (commit_fire) config_cover.sample(COMMIT_ACCEPTED);
      if (commit_reject_check) config_cover.sample(COMMIT_REJECTED_CHECK);
      if (commit_arm && commit_target_bad) config_cover.sample(COMMIT_REJECTED_TARGET);
      if (commit_cancel && commit_armed) config_cover.sample(COMMIT_CANCELLED);
      if (write_valid && window_hold) config_cover.sample(WRITE_HELD);
      if (write_valid) config_cover.sample(I2C_WRITE);
      if (read_take) config_cover.sample(I2C_READ);
      if (i2c_scl_rise && i2c_state == I2C_ADDRESS_STATE && i2c_count == I2C_LAST_BIT &&
          i2c_state_next == I2C_IDLE_STATE)
        config_cover.sample(I2C_REFUSED);
      if (counter_event[COUNTER_UPSET_CONFIG]) config_cover.sample(UPSET_CONFIG_COUNTED);
      if (counter_event[COUNTER_UPSET_CONTROL]) config_cover.sample(UPSET_CONTROL_COUNTED);
    end
  end

  // Frame counters and the output self-check: a pulse of frame_event is a
  // frame counted, and bit 4 a frame that failed the self-check
  typedef enum int {
    COUNT_LINK_ERR,
    COUNT_ZERO_SUM,
    COUNT_TRUNC,
    COUNT_STROBE_ERR,
    COUNT_CRC_MISMATCH
  } frame_count_e;

  covergroup cg_frame_count with function sample (frame_count_e counter);
    counted: coverpoint counter {
      bins link_error = {COUNT_LINK_ERR};
      bins zero_sum = {COUNT_ZERO_SUM};
      bins truncation = {COUNT_TRUNC};
      bins strobe_error = {COUNT_STROBE_ERR};
      bins self_check_hit = {COUNT_CRC_MISMATCH};
    }
  endgroup

  cg_frame_count frame_count_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < `MT_FRAME_COUNTERS; k++) if (frame_event[k]) frame_count_cover.sample(frame_count_e'(k));
    end
  end

  // Pattern generator and snapshot buffer. These points take nothing from
  // inside the block: the commits and stimulus come from the testbench, and
  // the register traffic is decoded from the I2C pins, so a read value is
  // the one that the scoreboard compares with the model.
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int I2C_FILTER = 3;
  localparam int I2C_BYTE_BITS = 9;
  localparam int RING_FULL_SLOTS = `MT_SNAPSHOT_DEPTH + 2;
  localparam logic [6:0] KINDS_INPUT = 7'h03;
  localparam logic [6:0] KINDS_OUTPUT = 7'h7D;
  localparam int KIND_MANUAL = 7;

  typedef enum int {
    LINKS_OTHER,
    LINKS_MIXED,
    LINKS_ALL
  } pattern_links_e;

  covergroup cg_pattern with function sample (int length_code, int slip, bit header, pattern_links_e links);
    length: coverpoint length_code {bins code[] = {[0 : `MT_PATTERN_LENGTH_MAX]};}
    slip: coverpoint slip {
      bins zero = {0};
      bins one = {1};
      bins middle = {[2 : 30]};
      bins top = {31};
    }
    header: coverpoint header {
      bins as_stored = {1'b0};
      bins replaced = {1'b1};
    }
    links: coverpoint links {
      bins mixed = {LINKS_MIXED};
      bins all_twelve = {LINKS_ALL};
    }
  endgroup

  // Kind 7 stands for a manual trigger
  covergroup cg_snapshot_trigger with function sample (bit source, int kind);
    input_words: coverpoint kind iff (source == `MT_SNAPSHOT_SOURCE_INPUT) {
      bins crossing = {`MT_TRIGGER_CROSSING};
      bins link = {`MT_TRIGGER_LINK};
      bins manual = {KIND_MANUAL};
    }
    output_frames: coverpoint kind iff (source == `MT_SNAPSHOT_SOURCE_OUTPUT) {
      bins crossing = {`MT_TRIGGER_CROSSING};
      bins link_error = {`MT_TRIGGER_FLAG_FIRST};
      bins zero_sum = {`MT_TRIGGER_FLAG_FIRST + 1};
      bins truncation = {`MT_TRIGGER_FLAG_FIRST + 2};
      bins strobe_error = {`MT_TRIGGER_FLAG_FIRST + 3};
      bins self_check = {`MT_TRIGGER_SELF_CHECK};
      bins manual = {KIND_MANUAL};
    }
  endgroup

  typedef enum int {
    SNAPSHOT_POST_ZERO,
    SNAPSHOT_POST_FIFTEEN,
    SNAPSHOT_STOPPED,
    SNAPSHOT_RING_CUT,
    SNAPSHOT_ARM_REFUSED,
    SNAPSHOT_READ_REFUSED
  } snapshot_event_e;

  covergroup cg_snapshot with function sample (snapshot_event_e event_kind);
    snapshot: coverpoint event_kind {
      bins post_zero = {SNAPSHOT_POST_ZERO};
      bins post_fifteen = {SNAPSHOT_POST_FIFTEEN};
      bins software_stop = {SNAPSHOT_STOPPED};
      bins full_ring_cut = {SNAPSHOT_RING_CUT};
      bins arm_refused = {SNAPSHOT_ARM_REFUSED};
      bins window_read_refused = {SNAPSHOT_READ_REFUSED};
    }
  endgroup

  typedef enum int {
    WINDOW_READ_REFUSED,
    WINDOW_WRITE_REFUSED,
    FLAG_PARITY,
    FLAG_CROSSING_RESET,
    FLAG_MISSING_STROBE
  } generator_event_e;

  covergroup cg_generator with function sample (generator_event_e event_kind);
    generator: coverpoint event_kind {
      bins window_read_refused = {WINDOW_READ_REFUSED};
      bins window_write_refused = {WINDOW_WRITE_REFUSED};
      bins parity_failure = {FLAG_PARITY};
      bins crossing_reset_off_wrap = {FLAG_CROSSING_RESET};
      bins missing_strobe = {FLAG_MISSING_STROBE};
    }
  endgroup

  cg_pattern          pattern_cover = new();
  cg_snapshot_trigger snapshot_trigger_cover = new();
  cg_snapshot         snapshot_cover = new();
  cg_generator        generator_cover = new();

  // I2C bus, with the target's own glitch filter length
  logic [I2C_FILTER-1:0] scl_samples;
  logic [I2C_FILTER-1:0] sda_samples;
  logic                  scl_level;
  logic                  sda_level;
  logic                  bus_open;
  logic                  bus_addressed;
  logic                  bus_reading;
  int                    bus_bits;
  int                    bus_bytes;
  logic [8:0]            bus_shift;
  logic [7:0]            pointer_high;
  int                    pointer;

  // Snapshot settings as written, and the run of the last arm that was not refused
  longint    now;
  bit        snapshot_source;
  bit [6:0]  snapshot_kinds;
  bit [3:0]  snapshot_post;
  bit        run_known;
  bit        run_source;
  bit [6:0]  run_kinds;
  bit [3:0]  run_post;
  bit        run_manual;
  bit        run_stopped;
  longint    run_armed_at;
  longint    run_stopped_at;
  bit [7:0]  status_read;

  // Pattern window accesses since PATTERN_STATUS bit 1 last read clear, and
  // the causes of flagged crossings since GEN_ERROR_COUNT was last read.
  // A flipped memory bit fails on every replay until its word is written again.
  int        window_reads;
  int        window_writes;
  bit        refusal_seen;
  int        gen_count;
  bit        cause_parity;
  bit        cause_crossing_reset;
  bit        cause_missing_strobe;
  bit        cause_commit;
  bit        parity_pending;
  int        flips_seen;
  int        commits_seen;
  longint    period_seen;
  int        crossing_before;

  function automatic bit [6:0] visible_kinds(bit source);
    return (source == `MT_SNAPSHOT_SOURCE_OUTPUT) ? KINDS_OUTPUT : KINDS_INPUT;
  endfunction

  function automatic bit in_pattern_window(int address);
    return address >= `MT_PATTERN_WINDOW_BASE && address <= `MT_PATTERN_WINDOW_END;
  endfunction

  function automatic void clear_causes();
    cause_parity         = parity_pending;
    cause_crossing_reset = 1'b0;
    cause_missing_strobe = 1'b0;
    cause_commit         = 1'b0;
  endfunction

  function automatic void register_written(int address, bit [7:0] value);
    if (in_pattern_window(address)) begin
      window_writes++;
      if (mt_conc_tb.tests != null && mt_conc_tb.tests.pattern_source_now == '0) parity_pending = 1'b0;
    end
    case (address)
      `MT_REG_SNAPSHOT_SOURCE:  snapshot_source = value[0];
      `MT_REG_SNAPSHOT_TRIGGER: snapshot_kinds = value[6:0];
      `MT_REG_SNAPSHOT_POST:    snapshot_post = value[3:0];
      `MT_REG_COMMIT_CTRL:      cause_commit = 1'b1;
      `MT_REG_COUNTER_CLEAR: begin
        if (value[`MT_CLEAR_PATTERN_REFUSED]) begin
          window_reads  = 0;
          window_writes = 0;
          refusal_seen  = 1'b0;
        end
        if (value[`MT_CLEAR_GEN_ERROR]) gen_count = 0;
      end
      `MT_REG_SNAPSHOT_CTRL: begin
        if (value[`MT_SNAPSHOT_ARM] && (snapshot_kinds & ~visible_kinds(snapshot_source)) == '0) begin
          run_known    = 1'b1;
          run_source   = snapshot_source;
          run_kinds    = snapshot_kinds;
          run_post     = snapshot_post;
          run_manual   = 1'b0;
          run_stopped  = 1'b0;
          run_armed_at = now;
        end
        if (value[`MT_SNAPSHOT_TRIGGER] && run_known) run_manual = 1'b1;
        if (value[`MT_SNAPSHOT_STOP] && run_known && !run_stopped) begin
          run_stopped    = 1'b1;
          run_stopped_at = now;
        end
      end
      default: ;
    endcase
  endfunction

  // A run whose trigger has one possible cause names that kind
  function automatic void snapshot_status_read(bit [7:0] status);
    status_read = status;
    if (status[`MT_SNAPSHOT_STATUS_ARM_REFUSED]) snapshot_cover.sample(SNAPSHOT_ARM_REFUSED);
    if (status[`MT_SNAPSHOT_STATUS_READ_REFUSED]) snapshot_cover.sample(SNAPSHOT_READ_REFUSED);
    if (!run_known) return;
    if (status[`MT_SNAPSHOT_STATUS_TRIGGERED]) begin
      if (run_kinds == '0 && run_manual) snapshot_trigger_cover.sample(run_source, KIND_MANUAL);
      else if (!run_manual && $onehot(run_kinds))
        for (int kind = 0; kind < `MT_SNAPSHOT_TRIGGER_W; kind++)
          if (run_kinds[kind]) snapshot_trigger_cover.sample(run_source, kind);
    end
    if (status[`MT_SNAPSHOT_STATUS_DONE] && status[`MT_SNAPSHOT_STATUS_TRIGGERED] && !run_stopped) begin
      if (run_post == 0) snapshot_cover.sample(SNAPSHOT_POST_ZERO);
      if (run_post == 15) snapshot_cover.sample(SNAPSHOT_POST_FIFTEEN);
    end
    if (status[`MT_SNAPSHOT_STATUS_DONE] && !status[`MT_SNAPSHOT_STATUS_TRIGGERED] && run_stopped)
      snapshot_cover.sample(SNAPSHOT_STOPPED);
  endfunction

  // An untriggered run stopped after the ring filled keeps 15 entries only
  // when the stop cut one
  function automatic void snapshot_valid_read(bit [7:0] valid);
    if (run_known && run_stopped && status_read[`MT_SNAPSHOT_STATUS_DONE] &&
        !status_read[`MT_SNAPSHOT_STATUS_TRIGGERED] && valid == `MT_SNAPSHOT_DEPTH - 1 &&
        run_stopped_at - run_armed_at > RING_FULL_SLOTS * SLOT)
      snapshot_cover.sample(SNAPSHOT_RING_CUT);
  endfunction

  // A refusal is put down to the window reads or writes since the bit was
  // last seen clear, when only one of the two happened
  function automatic void pattern_status_read(bit [7:0] status);
    if (!status[`MT_PATTERN_STATUS_REFUSED]) begin
      window_reads  = 0;
      window_writes = 0;
      refusal_seen  = 1'b0;
    end else if (!refusal_seen) begin
      if (window_writes == 0 && window_reads > 0) generator_cover.sample(WINDOW_READ_REFUSED);
      if (window_reads == 0 && window_writes > 0) generator_cover.sample(WINDOW_WRITE_REFUSED);
      refusal_seen = 1'b1;
    end
  endfunction

  // A rise of GEN_ERROR_COUNT with a single cause since the last read. A
  // missing strobe is no prediction failure, since the crossing number runs
  // on and a word captured without a strobe is never flagged, so its point is
  // a read after one, whose value the scoreboard holds to the model's.
  function automatic void gen_count_read(bit [7:0] count);
    if (int'(count) > gen_count) begin
      if (cause_parity && !cause_crossing_reset && !cause_missing_strobe && !cause_commit)
        generator_cover.sample(FLAG_PARITY);
      if (!cause_parity && cause_crossing_reset && !cause_missing_strobe && !cause_commit)
        generator_cover.sample(FLAG_CROSSING_RESET);
    end
    if (!cause_parity && !cause_crossing_reset && cause_missing_strobe && !cause_commit)
      generator_cover.sample(FLAG_MISSING_STROBE);
    gen_count = int'(count);
    clear_causes();
  endfunction

  function automatic void register_read(int address, bit [7:0] value);
    if (in_pattern_window(address)) window_reads++;
    case (address)
      `MT_REG_SNAPSHOT_STATUS: snapshot_status_read(value);
      `MT_REG_SNAPSHOT_VALID:  snapshot_valid_read(value);
      `MT_REG_PATTERN_STATUS:  pattern_status_read(value);
      `MT_REG_GEN_ERROR_COUNT: gen_count_read(value);
      default: ;
    endcase
  endfunction

  function automatic void pattern_commit_seen();
    bit [11:0] source;
    bit [11:0] enable;
    pattern_links_e links;
    cause_commit = 1'b1;
    if (mt_conc_tb.active == null) return;
    source = mt_conc_tb.tests.pattern_source_now;
    enable = mt_conc_tb.active.link_enable;
    if (source == '0) return;
    if (source == 12'hFFF) links = LINKS_ALL;
    else if ((source & enable) != '0 && (~source & enable) != '0) links = LINKS_MIXED;
    else links = LINKS_OTHER;
    pattern_cover.sample(mt_conc_tb.tests.pattern_length_now, mt_conc_tb.tests.pattern_slip_now,
                         mt_conc_tb.tests.pattern_header_now != 0, links);
  endfunction

  // Stimulus: each period the link source puts out, and each pattern memory flip
  function automatic void stimulus_seen();
    if (mt_conc_tb.u_source.last_out.number != period_seen) begin
      period_seen = mt_conc_tb.u_source.last_out.number;
      if (mt_conc_tb.u_source.last_out.fcmd == `MT_FCMD_CROSSING_RESET && crossing_before >= 0 &&
          crossing_before != CROSSINGS - 1)
        cause_crossing_reset = 1'b1;
      if (mt_conc_tb.u_source.last_out.kind == SLOT_MISSING && mt_conc_tb.tests != null &&
          mt_conc_tb.tests.pattern_source_now != '0)
        cause_missing_strobe = 1'b1;
      crossing_before = mt_conc_tb.u_source.last_out.crossing;
    end
    if (mt_conc_tb.pattern_flips_done != flips_seen) begin
      flips_seen     = mt_conc_tb.pattern_flips_done;
      parity_pending = 1'b1;
      cause_parity   = 1'b1;
    end
    if (mt_conc_tb.tests != null && mt_conc_tb.tests.pattern_commits != commits_seen) begin
      commits_seen = mt_conc_tb.tests.pattern_commits;
      pattern_commit_seen();
    end
  endfunction

  // One byte on the bus: the device address, the register address, then
  // data bytes written or read at consecutive addresses
  function automatic void bus_byte(bit [7:0] value, bit acknowledged);
    if (bus_bytes == 0) begin
      bus_addressed = value[7:1] == {`MT_I2C_BASE, i2c_addr} && acknowledged;
      bus_reading   = value[0];
    end else if (bus_addressed && bus_reading) begin
      register_read(pointer, value);
      pointer = (pointer + 1) % 65536;
    end else if (bus_addressed && bus_bytes == 1) begin
      pointer_high = value;
    end else if (bus_addressed && bus_bytes == 2) begin
      pointer = {pointer_high, value};
    end else if (bus_addressed) begin
      register_written(pointer, value);
      pointer = (pointer + 1) % 65536;
    end
    bus_bytes++;
  endfunction

  always @(posedge clk) begin
    logic [I2C_FILTER-1:0] scl_next;
    logic [I2C_FILTER-1:0] sda_next;
    logic                  scl_new;
    logic                  sda_new;
    if (!rst_n) begin
      scl_samples <= '1;
      sda_samples <= '1;
      scl_level   <= 1'b1;
      sda_level   <= 1'b1;
      bus_open        = 1'b0;
      bus_addressed   = 1'b0;
      run_known       = 1'b0;
      status_read     = '0;
      window_reads    = 0;
      window_writes   = 0;
      refusal_seen    = 1'b0;
      gen_count       = 0;
      crossing_before = -1;
      clear_causes();
    end else begin
      now++;
      stimulus_seen();

      // Bus levels after the filter, then START, STOP and each SCL rise
      scl_next = {scl_samples[I2C_FILTER-2:0], i2c_scl};
      sda_next = {sda_samples[I2C_FILTER-2:0], i2c_sda};
      scl_new  = (&scl_next) ? 1'b1 : ((|scl_next) ? scl_level : 1'b0);
      sda_new  = (&sda_next) ? 1'b1 : ((|sda_next) ? sda_level : 1'b0);
      if (scl_level && scl_new && sda_level && !sda_new) begin
        bus_open  = 1'b1;
        bus_bits  = 0;
        bus_bytes = 0;
      end else if (scl_level && scl_new && !sda_level && sda_new) begin
        bus_open = 1'b0;
      end else if (bus_open && !scl_level && scl_new) begin
        bus_shift = {bus_shift[7:0], sda_new};
        bus_bits++;
        if (bus_bits == I2C_BYTE_BITS) begin
          bus_byte(bus_shift[8:1], !bus_shift[0]);
          bus_bits = 0;
        end
      end
      scl_samples <= scl_next;
      sda_samples <= sda_next;
      scl_level   <= scl_new;
      sda_level   <= sda_new;
    end
  end

endmodule

bind mt_conc mt_conc_cover #(
    .MAX_LINKS(MAX_LINKS)
) u_cover (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .m_link_strobe      (m_link_strobe),
    .m_link_data        (m_link_data),
    .tok_valid          (tok_valid),
    .cfg_mode           (cfg_mode),
    .cfg_latent_width   (cfg_pack_latent_width),
    .cfg_bc_n           (cfg_pack_bc_n),
    .cfg_out_links      (cfg_out_links),
    .cfg_field_start    (cfg_field_start),
    .cfg_field_enable   (cfg_field_enable),
    .cfg_payload_cap    (cfg_payload_cap),
    .link_locked        (link_locked),
    .align_restart      (align_restart),
    .strobe_missing     (u_time_base.strobe_missing),
    .strobe_off         (u_time_base.strobe_off),
    .strobe_seen_zero   (u_time_base.seen_zero_reg),
    .relock             (u_time_base.relock),
    .relock_early       (u_time_base.relock_early),
    .fcmd_take          (u_time_base.fcmd_take),
    .fast_cmd           (s_fast_cmd),
    .cut_step           (u_payload_buffer.u_cut.en),
    .append             (u_payload_buffer.append),
    .cut_short          (u_payload_buffer.short_next),
    .fit_count          (u_payload_buffer.cut_next),
    .buf_discard        (buf_discard),
    .shadow_mode        (u_cfg_rad.shadow_mode),
    .pack_train         (pack_train),
    .frame_training     (u_packer.frame_training),
    .occupancy          (u_threshold_sel.cells_reg),
    .record_head        (u_threshold_sel.record_reg[`MT_REC_EMPTY_W-1:0]),
    .record_length      (u_threshold_sel.length_reg),
    .buf_mode           (cfg_buf_mode),
    .commit_fire        (commit_fire),
    .commit_reject_check(u_cfg_rad.u_commit.reject_check),
    .commit_arm         (u_cfg_rad.u_commit.arm),
    .commit_target_bad  (u_cfg_rad.u_commit.target_bad),
    .commit_cancel      (u_cfg_rad.u_commit.cancel),
    .commit_armed       (u_cfg_rad.u_commit.armed_reg),
    .write_valid        (u_cfg_rad.write_valid),
    .window_hold        (u_cfg_rad.window_hold),
    .read_take          (u_cfg_rad.u_i2c.read_take_reg),
    .i2c_state          (u_cfg_rad.u_i2c.state_reg),
    .i2c_state_next     (u_cfg_rad.u_i2c.state_next),
    .i2c_count          (u_cfg_rad.u_i2c.count_reg),
    .i2c_scl_rise       (u_cfg_rad.u_i2c.scl_rise),
    .counter_event      (u_cfg_rad.u_counters.event_pulse),
    .frame_event        (u_packer.frame_event),
    .report_acc         (u_packer.report_acc_reg),
    .i2c_scl            (i2c_scl),
    .i2c_sda            (i2c_sda_in),
    .i2c_addr           (i2c_addr)
);
