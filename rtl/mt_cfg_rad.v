// Configuration and radiation unit: I2C target, shadow register bank, commit machine, active
// copies for every unit, event and frame counters and upset counting. Mismatches of the
// configuration cells are ORed over two registered stages before they reach the counter.
// The same two stages, one bit per region, give the upset report that the packer gathers
// between data frames, so a mismatch in cycle t shows on upset_report in cycle t + 2.
`include "mt_defs.vh"

module mt_cfg_rad #(
    parameter MAX_LINKS = 13,
    parameter BUF_DEPTH = 12,
    parameter ACC_W = 16
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      i2c_scl,
    input  wire                                      i2c_sda_in,
    input  wire [                 `MT_I2C_LOW_W-1:0] i2c_addr,
    output wire                                      i2c_sda_oe,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only position 0 of the token line is needed here
    input  wire [                           `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                           `MT_L:0] tok_commit,
    input  wire [                   `MT_PHASE_W-1:0] phase,
    input  wire [                    `MT_CNUM_W-1:0] cnum_next,
    input  wire                                      tok_crossing_reset,
    output wire                                      commit_fire,
    input  wire                                      ev_strobe_err,
    input  wire                                      ev_fcmd_invalid,
    input  wire                                      ev_off_wrap,
    input  wire                                      ev_tag_mismatch,
    input  wire [            `MT_FRAME_COUNTERS-1:0] frame_event,
    input  wire [                  `MT_IN_LINKS-1:0] link_locked,
    input  wire                                      phase_locked,
    input  wire [                   `MT_ORBIT_W-1:0] orbit_count,
    input  wire [            `MT_CONTROL_UPSETS-1:0] upset_control,
    output wire [                  `MT_IN_LINKS-1:0] cfg_link_enable,
    output wire [                     `MT_RUN_W-1:0] cfg_lock_n,
    output wire [                    `MT_LOSS_W-1:0] cfg_loss_n,
    output wire [              `MT_TAG_OFFSET_W-1:0] cfg_tag_offset,
    output wire [          `MT_CELLS*`MT_GAIN_W-1:0] cfg_gain,
    output wire [        `MT_CELLS*`MT_THRESH_W-1:0] cfg_threshold,
    output wire [                    `MT_BC_N_W-1:0] cfg_select_bc_n,
    output wire [ `MT_CONV_WEIGHTS*`MT_WEIGHT_W-1:0] cfg_conv_weight,
    output wire [       `MT_FILTERS*`MT_SHIFT_W-1:0] cfg_conv_shift,
    output wire                                      cfg_conv_topology,
    output wire [`MT_DENSE_WEIGHTS*`MT_WEIGHT_W-1:0] cfg_dense_weight,
    output wire [       `MT_LATENTS*`MT_SCALE_W-1:0] cfg_dense_scale,
    output wire [       `MT_LATENTS*`MT_SHIFT_W-1:0] cfg_dense_shift,
    output wire [                      `MT_LW_W-1:0] cfg_latent_width,
    output wire                                      cfg_dense_topology,
    output wire [                    `MT_MODE_W-1:0] cfg_mode,
    output wire [                      `MT_LW_W-1:0] cfg_pack_latent_width,
    output wire [                    `MT_BC_N_W-1:0] cfg_pack_bc_n,
    output wire [               `MT_OUT_LINKS_W-1:0] cfg_out_links,
    output wire [             `MT_TRAIN_COUNT_W-1:0] cfg_train_count,
    output wire [                  `MT_HEADER_W-1:0] cfg_header,
    output wire [                    `MT_LINK_W-1:0] cfg_idle_word,
    output wire [                    `MT_LINK_W-1:0] cfg_train_word,
    output wire [        `MT_FIELDS*`MT_START_W-1:0] cfg_field_start,
    output wire [                    `MT_FIELDS-1:0] cfg_field_enable,
    output wire [                     `MT_CAP_W-1:0] cfg_payload_cap,
    output wire                                      upset,
    output wire [                  `MT_REPORT_W-1:0] upset_report,
    output wire [                    `MT_MODE_W-1:0] cfg_buf_mode,
    output wire [                     `MT_CAP_W-1:0] cfg_buf_payload_cap,
    output wire [                `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    output wire                                      buf_discard,
    output wire [                  `MT_IN_LINKS-1:0] cfg_pattern_source,
    output wire [          `MT_PATTERN_LENGTH_W-1:0] cfg_pattern_length,
    output wire [            `MT_PATTERN_SLIP_W-1:0] cfg_pattern_slip,
    output wire                                      cfg_pattern_header,
    output wire [              `MT_TAG_OFFSET_W-1:0] cfg_pattern_tag_offset,
    output wire                                      pattern_copy,
    output wire [                  `MT_IN_LINKS-1:0] pattern_restart,
    output wire                                      pattern_win_read,
    output wire                                      pattern_win_write,
    output wire [        `MT_PATTERN_WIN_ADDR_W-1:0] pattern_win_addr,
    output wire [                `MT_REGISTER_W-1:0] pattern_win_wdata,
    input  wire [                `MT_REGISTER_W-1:0] pattern_win_rdata,
    input  wire                                      gen_error_event,
    output wire                                      cfg_snapshot_source,
    output wire [        `MT_SNAPSHOT_TRIGGER_W-1:0] cfg_snapshot_trigger,
    output wire [           `MT_SNAPSHOT_POST_W-1:0] cfg_snapshot_post,
    output wire [                    `MT_CNUM_W-1:0] cfg_snapshot_crossing,
    output wire                                      snapshot_arm,
    output wire                                      snapshot_trigger,
    output wire                                      snapshot_stop,
    output wire                                      snapshot_win_read,
    output wire [       `MT_SNAPSHOT_WIN_ADDR_W-1:0] snapshot_win_addr,
    input  wire [                `MT_REGISTER_W-1:0] snapshot_win_rdata,
    input  wire [          `MT_SNAPSHOT_STATUS_W-1:0] snapshot_status,
    input  wire [          `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_trigger_entry,
    input  wire [          `MT_SNAPSHOT_VALID_W-1:0] snapshot_valid,
    input  wire [          `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_next,
    input  wire [                    `MT_CNUM_W-1:0] snapshot_trigger_crossing
);

  localparam COUNTERS = `MT_COUNTERS;
  localparam FRAME_COUNTERS = `MT_FRAME_COUNTERS;
  localparam FRAME_COUNT_W = `MT_FRAME_COUNTER_W;
  localparam SHADOW_BLOCKS = `MT_SHADOW_BLOCKS;
  localparam ACTIVE_GROUPS = `MT_CONFIG_GROUPS;
  // The pattern group and the snapshot settings join the active groups in the first OR stage
  localparam CONFIG_BLOCKS = SHADOW_BLOCKS + ACTIVE_GROUPS + 2;
  localparam REGIONS = `MT_REPORT_W;
  localparam LATE_REGIONS = REGIONS - 1;

  // Bits of upset_control
  localparam SOURCE_RESET = 0;
  localparam SOURCE_TIME_BASE = 1;
  localparam SOURCE_ALIGNER = 2;
  localparam SOURCE_OUTPUT = 3;

  // I2C target
  wire [`MT_REGISTER_ADDR_W-1:0] reg_addr;
  wire                           write_valid;
  wire [     `MT_REGISTER_W-1:0] write_data;
  wire [     `MT_REGISTER_W-1:0] read_data;
  wire                           read_take;
  wire                           read_ahead;
  wire                           i2c_upset;

  mt_i2c_target u_i2c (
      .clk        (clk),
      .rst_n      (rst_n),
      .i2c_scl    (i2c_scl),
      .i2c_sda_in (i2c_sda_in),
      .i2c_addr   (i2c_addr),
      .i2c_sda_oe (i2c_sda_oe),
      .reg_addr   (reg_addr),
      .write_valid(write_valid),
      .write_data (write_data),
      .read_data  (read_data),
      .read_take  (read_take),
      .read_ahead (read_ahead),
      .upset      (i2c_upset)
  );

  // The commit token between positions 1 and 57 holds writes back. Position 0 is phase 0,
  // where no write is applied anyway, so commit_fire stays out of the write path.
  wire window_hold;

  assign window_hold = |tok_commit[`MT_TP_PACK-1:1];

  // Register bank
  wire                                      ctrl_write;
  wire                                      target_lo_write;
  wire                                      target_hi_write;
  wire                                      clear_write;
  wire                                      frame_clear_write;
  wire                                      apply_valid;
  wire [           `MT_REGISTER_ADDR_W-1:0] apply_addr;
  wire [                `MT_REGISTER_W-1:0] apply_data;
  wire [                `MT_REGISTER_W-1:0] bank_read_data;
  wire [                `MT_REGISTER_W-1:0] test_read_data;
  wire [           `MT_COMMIT_STATUS_W-1:0] commit_status;
  wire [                    `MT_CNUM_W-1:0] commit_target;
  wire [            `MT_CHECK_STATUS_W-1:0] check_status;
  wire [        `MT_COUNTER_W*COUNTERS-1:0] counter_value;
  wire [  FRAME_COUNT_W*FRAME_COUNTERS-1:0] frame_count;
  wire [                 SHADOW_BLOCKS-1:0] shadow_mismatch;
  wire                                      regs_upset;
  wire                                      capture_upset;

  wire [                    `MT_MODE_W-1:0] shadow_mode;
  wire [                      `MT_LW_W-1:0] shadow_latent_width;
  wire [                    `MT_BC_N_W-1:0] shadow_bc_n;
  wire [               `MT_OUT_LINKS_W-1:0] shadow_out_links;
  wire [                  `MT_IN_LINKS-1:0] shadow_link_enable;
  wire [                     `MT_RUN_W-1:0] shadow_lock_n;
  wire [                    `MT_LOSS_W-1:0] shadow_loss_n;
  wire [              `MT_TAG_OFFSET_W-1:0] shadow_tag_offset;
  wire [             `MT_TRAIN_COUNT_W-1:0] shadow_train_count;
  wire [                  `MT_HEADER_W-1:0] shadow_header;
  wire [                    `MT_LINK_W-1:0] shadow_idle_word;
  wire [                    `MT_LINK_W-1:0] shadow_train_word;
  wire [        `MT_FIELDS*`MT_START_W-1:0] shadow_field_start;
  wire [                    `MT_FIELDS-1:0] shadow_field_enable;
  wire [                     `MT_CAP_W-1:0] shadow_payload_cap;
  wire [                `MT_AUTO_MAX_W-1:0] shadow_auto_max_cells;
  wire [          `MT_CELLS*`MT_GAIN_W-1:0] shadow_gain;
  wire [        `MT_CELLS*`MT_THRESH_W-1:0] shadow_threshold;
  wire [ `MT_CONV_WEIGHTS*`MT_WEIGHT_W-1:0] shadow_conv_weight;
  wire [       `MT_FILTERS*`MT_SHIFT_W-1:0] shadow_conv_shift;
  wire [`MT_DENSE_WEIGHTS*`MT_WEIGHT_W-1:0] shadow_dense_weight;
  wire [       `MT_LATENTS*`MT_SCALE_W-1:0] shadow_dense_scale;
  wire [       `MT_LATENTS*`MT_SHIFT_W-1:0] shadow_dense_shift;
  wire [                  `MT_IN_LINKS-1:0] shadow_pattern_source;
  wire [          `MT_PATTERN_LENGTH_W-1:0] shadow_pattern_length;
  wire [            `MT_PATTERN_SLIP_W-1:0] shadow_pattern_slip;
  wire                                      shadow_pattern_header;

  mt_cfg_regs #(
      .MAX_LINKS(MAX_LINKS),
      .BUF_DEPTH(BUF_DEPTH),
      .ACC_W    (ACC_W)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .write_valid          (write_valid),
      .reg_addr             (reg_addr),
      .write_data           (write_data),
      .read_data            (bank_read_data),
      .phase                (phase),
      .window_hold          (window_hold),
      .ctrl_write           (ctrl_write),
      .target_lo_write      (target_lo_write),
      .target_hi_write      (target_hi_write),
      .clear_write          (clear_write),
      .frame_clear_write    (frame_clear_write),
      .apply_valid          (apply_valid),
      .apply_addr           (apply_addr),
      .apply_data           (apply_data),
      .commit_status        (commit_status),
      .commit_target        (commit_target),
      .check_status         (check_status),
      .counter_value        (counter_value),
      .frame_count          (frame_count),
      .read_take            (read_take),
      .link_locked          (link_locked),
      .phase_locked         (phase_locked),
      .orbit_count          (orbit_count),
      .shadow_mode          (shadow_mode),
      .shadow_latent_width  (shadow_latent_width),
      .shadow_bc_n          (shadow_bc_n),
      .shadow_out_links     (shadow_out_links),
      .shadow_link_enable   (shadow_link_enable),
      .shadow_lock_n        (shadow_lock_n),
      .shadow_loss_n        (shadow_loss_n),
      .shadow_tag_offset    (shadow_tag_offset),
      .shadow_train_count   (shadow_train_count),
      .shadow_header        (shadow_header),
      .shadow_idle_word     (shadow_idle_word),
      .shadow_train_word    (shadow_train_word),
      .shadow_field_start   (shadow_field_start),
      .shadow_field_enable  (shadow_field_enable),
      .shadow_payload_cap   (shadow_payload_cap),
      .shadow_auto_max_cells(shadow_auto_max_cells),
      .shadow_gain          (shadow_gain),
      .shadow_threshold     (shadow_threshold),
      .shadow_conv_weight   (shadow_conv_weight),
      .shadow_conv_shift    (shadow_conv_shift),
      .shadow_dense_weight  (shadow_dense_weight),
      .shadow_dense_scale   (shadow_dense_scale),
      .shadow_dense_shift   (shadow_dense_shift),
      .shadow_pattern_source(shadow_pattern_source),
      .shadow_pattern_length(shadow_pattern_length),
      .shadow_pattern_slip  (shadow_pattern_slip),
      .shadow_pattern_header(shadow_pattern_header),
      .shadow_mismatch      (shadow_mismatch),
      .upset                (regs_upset),
      .capture_upset        (capture_upset)
  );

  // Shadow check
  wire check_ok;
  wire check_upset;

  mt_cfg_check #(
      .MAX_LINKS(MAX_LINKS)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .mode          (shadow_mode),
      .latent_width  (shadow_latent_width),
      .bc_n          (shadow_bc_n),
      .out_links     (shadow_out_links),
      .lock_n        (shadow_lock_n),
      .loss_n        (shadow_loss_n),
      .field_start   (shadow_field_start),
      .field_enable  (shadow_field_enable),
      .payload_cap   (shadow_payload_cap),
      .auto_max_cells(shadow_auto_max_cells),
      .pattern_length(shadow_pattern_length),
      .check_status  (check_status),
      .check_ok      (check_ok),
      .upset         (check_upset)
  );

  // Commit machine
  wire commit_upset;

  mt_commit_ctrl u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .token_start       (tok_valid[0]),
      .tok_crossing_reset(tok_crossing_reset),
      .cnum_next         (cnum_next),
      .window_hold       (window_hold),
      .pack_loaded       (tok_commit[`MT_TP_PACK-1]),
      .check_ok          (check_ok),
      .ctrl_write        (ctrl_write),
      .target_lo_write   (target_lo_write),
      .target_hi_write   (target_hi_write),
      .write_data        (apply_data),
      .commit_fire       (commit_fire),
      .commit_status     (commit_status),
      .commit_target     (commit_target),
      .upset             (commit_upset)
  );

  // Active copies
  wire [ACTIVE_GROUPS-1:0] active_mismatch;

  mt_cfg_active u_active (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tok_commit            (tok_commit),
      .shadow_mode           (shadow_mode),
      .shadow_latent_width   (shadow_latent_width),
      .shadow_bc_n           (shadow_bc_n),
      .shadow_out_links      (shadow_out_links),
      .shadow_link_enable    (shadow_link_enable),
      .shadow_lock_n         (shadow_lock_n),
      .shadow_loss_n         (shadow_loss_n),
      .shadow_tag_offset     (shadow_tag_offset),
      .shadow_train_count    (shadow_train_count),
      .shadow_header         (shadow_header),
      .shadow_idle_word      (shadow_idle_word),
      .shadow_train_word     (shadow_train_word),
      .shadow_field_start    (shadow_field_start),
      .shadow_field_enable   (shadow_field_enable),
      .shadow_payload_cap    (shadow_payload_cap),
      .shadow_auto_max_cells (shadow_auto_max_cells),
      .shadow_gain           (shadow_gain),
      .shadow_threshold      (shadow_threshold),
      .shadow_conv_weight    (shadow_conv_weight),
      .shadow_conv_shift     (shadow_conv_shift),
      .shadow_dense_weight   (shadow_dense_weight),
      .shadow_dense_scale    (shadow_dense_scale),
      .shadow_dense_shift    (shadow_dense_shift),
      .cfg_link_enable       (cfg_link_enable),
      .cfg_lock_n            (cfg_lock_n),
      .cfg_loss_n            (cfg_loss_n),
      .cfg_tag_offset        (cfg_tag_offset),
      .cfg_gain              (cfg_gain),
      .cfg_threshold         (cfg_threshold),
      .cfg_select_bc_n       (cfg_select_bc_n),
      .cfg_conv_weight       (cfg_conv_weight),
      .cfg_conv_shift        (cfg_conv_shift),
      .cfg_conv_topology     (cfg_conv_topology),
      .cfg_dense_weight      (cfg_dense_weight),
      .cfg_dense_scale       (cfg_dense_scale),
      .cfg_dense_shift       (cfg_dense_shift),
      .cfg_latent_width      (cfg_latent_width),
      .cfg_dense_topology    (cfg_dense_topology),
      .cfg_mode              (cfg_mode),
      .cfg_pack_latent_width (cfg_pack_latent_width),
      .cfg_pack_bc_n         (cfg_pack_bc_n),
      .cfg_out_links         (cfg_out_links),
      .cfg_train_count       (cfg_train_count),
      .cfg_header            (cfg_header),
      .cfg_idle_word         (cfg_idle_word),
      .cfg_train_word        (cfg_train_word),
      .cfg_field_start       (cfg_field_start),
      .cfg_field_enable      (cfg_field_enable),
      .cfg_payload_cap       (cfg_payload_cap),
      .cfg_buf_mode          (cfg_buf_mode),
      .cfg_buf_payload_cap   (cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .buf_discard           (buf_discard),
      .active_mismatch       (active_mismatch)
  );

  // Pattern group
  wire pattern_mismatch;
  wire pattern_copy_upset;

  mt_cfg_pattern u_pattern (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .load                  (tok_commit[`MT_TP_PATTERN_CFG-1]),
      .shadow_pattern_source (shadow_pattern_source),
      .shadow_pattern_length (shadow_pattern_length),
      .shadow_pattern_slip   (shadow_pattern_slip),
      .shadow_pattern_header (shadow_pattern_header),
      .shadow_tag_offset     (shadow_tag_offset),
      .cfg_pattern_source    (cfg_pattern_source),
      .cfg_pattern_length    (cfg_pattern_length),
      .cfg_pattern_slip      (cfg_pattern_slip),
      .cfg_pattern_header    (cfg_pattern_header),
      .cfg_pattern_tag_offset(cfg_pattern_tag_offset),
      .pattern_copy          (pattern_copy),
      .pattern_restart       (pattern_restart),
      .mismatch              (pattern_mismatch),
      .upset                 (pattern_copy_upset)
  );

  // Windows
  wire pattern_owned;
  wire pattern_refused;
  wire windows_upset;

  assign pattern_owned = |cfg_pattern_source;

  mt_cfg_windows u_windows (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_addr          (reg_addr),
      .read_ahead        (read_ahead),
      .register_read_data(bank_read_data | test_read_data),
      .read_data         (read_data),
      .apply_valid       (apply_valid),
      .apply_addr        (apply_addr),
      .apply_data        (apply_data),
      .pattern_owned     (pattern_owned),
      .pattern_refused   (pattern_refused),
      .pattern_win_read  (pattern_win_read),
      .pattern_win_write (pattern_win_write),
      .pattern_win_addr  (pattern_win_addr),
      .pattern_win_wdata (pattern_win_wdata),
      .pattern_win_rdata (pattern_win_rdata),
      .snapshot_win_read (snapshot_win_read),
      .snapshot_win_addr (snapshot_win_addr),
      .snapshot_win_rdata(snapshot_win_rdata),
      .upset             (windows_upset)
  );

  // Pattern and snapshot registers
  wire snapshot_settings_mismatch;
  wire test_regs_upset;

  mt_cfg_test_regs u_test_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apply_valid              (apply_valid),
      .apply_addr               (apply_addr),
      .apply_data               (apply_data),
      .clear_write              (clear_write),
      .reg_addr                 (reg_addr),
      .read_data                (test_read_data),
      .gen_error_event          (gen_error_event),
      .pattern_owned            (pattern_owned),
      .pattern_refused          (pattern_refused),
      .snapshot_status          (snapshot_status),
      .snapshot_trigger_entry   (snapshot_trigger_entry),
      .snapshot_valid           (snapshot_valid),
      .snapshot_next            (snapshot_next),
      .snapshot_trigger_crossing(snapshot_trigger_crossing),
      .cfg_snapshot_source      (cfg_snapshot_source),
      .cfg_snapshot_trigger     (cfg_snapshot_trigger),
      .cfg_snapshot_post        (cfg_snapshot_post),
      .cfg_snapshot_crossing    (cfg_snapshot_crossing),
      .snapshot_arm             (snapshot_arm),
      .snapshot_trigger         (snapshot_trigger),
      .snapshot_stop            (snapshot_stop),
      .settings_mismatch        (snapshot_settings_mismatch),
      .upset                    (test_regs_upset)
  );

  // Configuration upsets, two OR stages
  wire [CONFIG_BLOCKS-1:0] config_block_reg;
  wire                     config_upset_reg;
  wire                     config_block_mismatch;
  wire                     config_upset_mismatch;

  mt_tmr_reg #(
      .WIDTH(CONFIG_BLOCKS)
  ) u_config_block (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({snapshot_settings_mismatch, pattern_mismatch, active_mismatch, shadow_mismatch}),
      .q       (config_block_reg),
      .mismatch(config_block_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_config_upset (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (|config_block_reg),
      .q       (config_upset_reg),
      .mismatch(config_upset_mismatch)
  );

  // Control-state upsets, this unit and the others
  wire control_upset_reg;
  wire control_upset_mismatch;
  wire counters_upset;
  wire frame_counters_upset;

  wire region_upset_mismatch;
  wire report_upset_mismatch;

  assign upset = i2c_upset | regs_upset | capture_upset | check_upset | commit_upset |
      counters_upset | frame_counters_upset | config_block_mismatch | config_upset_mismatch |
      control_upset_mismatch | region_upset_mismatch | report_upset_mismatch |
      pattern_copy_upset | windows_upset | test_regs_upset;

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_control_upset (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (upset | (|upset_control)),
      .q       (control_upset_reg),
      .mismatch(control_upset_mismatch)
  );

  // Upset report
  // Region 0 reuses the configuration stage 1, regions 3 down to 1 get their own stage 1.
  wire [LATE_REGIONS-1:0] region_next;
  wire [LATE_REGIONS-1:0] region_upset_reg;

  assign region_next = {
    upset_control[SOURCE_OUTPUT] | upset,
    upset_control[SOURCE_ALIGNER],
    upset_control[SOURCE_RESET] | upset_control[SOURCE_TIME_BASE]
  };

  mt_tmr_reg #(
      .WIDTH(LATE_REGIONS)
  ) u_region_upset (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (region_next),
      .q       (region_upset_reg),
      .mismatch(region_upset_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(REGIONS)
  ) u_report_upset (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({region_upset_reg, |config_block_reg}),
      .q       (upset_report),
      .mismatch(report_upset_mismatch)
  );

  // Counters, in COUNTER_CLEAR bit order
  mt_event_counters #(
      .COUNTERS(COUNTERS)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .event_pulse({
        control_upset_reg,
        config_upset_reg,
        ev_tag_mismatch,
        ev_off_wrap,
        ev_fcmd_invalid,
        ev_strobe_err
      }),
      .clear(apply_data[COUNTERS-1:0] & {COUNTERS{clear_write}}),
      .count(counter_value),
      .upset(counters_upset)
  );

  // Frame counters, in FRAME_COUNTER_CLEAR bit order
  wire [FRAME_COUNTERS-1:0] frame_clear;

  assign frame_clear = apply_data[FRAME_COUNTERS-1:0] & {FRAME_COUNTERS{frame_clear_write}};

  mt_event_counters #(
      .COUNTERS(FRAME_COUNTERS),
      .COUNT_W (FRAME_COUNT_W)
  ) u_frame_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(frame_event),
      .clear      (frame_clear),
      .count      (frame_count),
      .upset      (frame_counters_upset)
  );

endmodule
