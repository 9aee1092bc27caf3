// Registers of the pattern generator and the snapshot buffer: GEN_ERROR_COUNT, PATTERN_STATUS,
// SNAPSHOT_CTRL, the snapshot status bytes and the snapshot settings. The settings are plain
// registers of mt_dice_bit cells that a write changes when it is applied, with no shadow, because
// the snapshot reads them only at its arm.
`include "mt_defs.vh"

module mt_cfg_test_regs (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              apply_valid,
    input  wire [   `MT_REGISTER_ADDR_W-1:0] apply_addr,
    input  wire [        `MT_REGISTER_W-1:0] apply_data,
    input  wire                              clear_write,
    input  wire [   `MT_REGISTER_ADDR_W-1:0] reg_addr,
    output reg  [        `MT_REGISTER_W-1:0] read_data,
    input  wire                              gen_error_event,
    input  wire                              pattern_owned,
    input  wire                              pattern_refused,
    input  wire [  `MT_SNAPSHOT_STATUS_W-1:0] snapshot_status,
    input  wire [ `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_trigger_entry,
    input  wire [ `MT_SNAPSHOT_VALID_W-1:0] snapshot_valid,
    input  wire [ `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_next,
    input  wire [            `MT_CNUM_W-1:0] snapshot_trigger_crossing,
    output wire                              cfg_snapshot_source,
    output wire [`MT_SNAPSHOT_TRIGGER_W-1:0] cfg_snapshot_trigger,
    output wire [   `MT_SNAPSHOT_POST_W-1:0] cfg_snapshot_post,
    output wire [            `MT_CNUM_W-1:0] cfg_snapshot_crossing,
    output wire                              snapshot_arm,
    output wire                              snapshot_trigger,
    output wire                              snapshot_stop,
    output wire                              settings_mismatch,
    output wire                              upset
);

  localparam DATA_W = `MT_REGISTER_W;
  localparam CNUM_W = `MT_CNUM_W;
  localparam HIGH_W = CNUM_W - DATA_W;
  localparam SETTINGS = 5;

  // Applied writes
  wire ctrl_write;
  wire source_write;
  wire trigger_write;
  wire post_write;
  wire crossing_lo_write;
  wire crossing_hi_write;

  assign ctrl_write = apply_valid & (apply_addr == `MT_REG_SNAPSHOT_CTRL);
  assign source_write = apply_valid & (apply_addr == `MT_REG_SNAPSHOT_SOURCE);
  assign trigger_write = apply_valid & (apply_addr == `MT_REG_SNAPSHOT_TRIGGER);
  assign post_write = apply_valid & (apply_addr == `MT_REG_SNAPSHOT_POST);
  assign crossing_lo_write = apply_valid & (apply_addr == `MT_REG_SNAPSHOT_CROSSING_LO);
  assign crossing_hi_write = apply_valid & (apply_addr == `MT_REG_SNAPSHOT_CROSSING_HI);

  // Snapshot control pulses
  assign snapshot_arm = ctrl_write & apply_data[`MT_SNAPSHOT_ARM];
  assign snapshot_trigger = ctrl_write & apply_data[`MT_SNAPSHOT_TRIGGER];
  assign snapshot_stop = ctrl_write & apply_data[`MT_SNAPSHOT_STOP];

  // Snapshot settings
  wire [SETTINGS-1:0] setting_mismatch;

  mt_cfg_copy #(
      .WIDTH(1)
  ) u_source (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (source_write),
      .d       (apply_data[0]),
      .q       (cfg_snapshot_source),
      .mismatch(setting_mismatch[0])
  );

  mt_cfg_copy #(
      .WIDTH(`MT_SNAPSHOT_TRIGGER_W)
  ) u_trigger (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (trigger_write),
      .d       (apply_data[`MT_SNAPSHOT_TRIGGER_W-1:0]),
      .q       (cfg_snapshot_trigger),
      .mismatch(setting_mismatch[1])
  );

  mt_cfg_copy #(
      .WIDTH(`MT_SNAPSHOT_POST_W)
  ) u_post (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (post_write),
      .d       (apply_data[`MT_SNAPSHOT_POST_W-1:0]),
      .q       (cfg_snapshot_post),
      .mismatch(setting_mismatch[2])
  );

  mt_cfg_copy #(
      .WIDTH(DATA_W)
  ) u_crossing_lo (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (crossing_lo_write),
      .d       (apply_data),
      .q       (cfg_snapshot_crossing[DATA_W-1:0]),
      .mismatch(setting_mismatch[3])
  );

  mt_cfg_copy #(
      .WIDTH(HIGH_W)
  ) u_crossing_hi (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (crossing_hi_write),
      .d       (apply_data[HIGH_W-1:0]),
      .q       (cfg_snapshot_crossing[CNUM_W-1:DATA_W]),
      .mismatch(setting_mismatch[4])
  );

  assign settings_mismatch = |setting_mismatch;

  // GEN_ERROR_COUNT
  wire [`MT_COUNTER_W-1:0] gen_error_count;
  wire                     counter_upset;

  mt_event_counters #(
      .COUNTERS(1)
  ) u_gen_error (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(gen_error_event),
      .clear      (clear_write & apply_data[`MT_CLEAR_GEN_ERROR]),
      .count      (gen_error_count),
      .upset      (counter_upset)
  );

  // Refused window access, sticky until cleared; a clear wins over a refusal in its cycle
  wire refused_reg;
  wire refused_next;
  wire refused_mismatch;

  assign refused_next = ~(clear_write & apply_data[`MT_CLEAR_PATTERN_REFUSED]) &
      (refused_reg | pattern_refused);

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_refused (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (refused_next),
      .q       (refused_reg),
      .mismatch(refused_mismatch)
  );

  assign upset = counter_upset | refused_mismatch;

  // Read mux
  wire [DATA_W-1:0] pattern_status_byte;
  wire [DATA_W-1:0] trigger_crossing_hi;
  wire [DATA_W-1:0] crossing_hi;

  assign pattern_status_byte = {{(DATA_W - 2) {1'b0}}, refused_reg, pattern_owned};
  assign trigger_crossing_hi = {{(DATA_W - HIGH_W) {1'b0}}, snapshot_trigger_crossing[CNUM_W-1:DATA_W]};
  assign crossing_hi = {{(DATA_W - HIGH_W) {1'b0}}, cfg_snapshot_crossing[CNUM_W-1:DATA_W]};

  always @* begin
    case (reg_addr)
      `MT_REG_GEN_ERROR_COUNT: read_data = gen_error_count;
      `MT_REG_PATTERN_STATUS: read_data = pattern_status_byte;
      `MT_REG_SNAPSHOT_STATUS: read_data = {{(DATA_W - `MT_SNAPSHOT_STATUS_W) {1'b0}}, snapshot_status};
      `MT_REG_SNAPSHOT_TRIGGER_ENTRY:
      read_data = {{(DATA_W - `MT_SNAPSHOT_ENTRY_W) {1'b0}}, snapshot_trigger_entry};
      `MT_REG_SNAPSHOT_VALID: read_data = {{(DATA_W - `MT_SNAPSHOT_VALID_W) {1'b0}}, snapshot_valid};
      `MT_REG_SNAPSHOT_NEXT: read_data = {{(DATA_W - `MT_SNAPSHOT_ENTRY_W) {1'b0}}, snapshot_next};
      `MT_REG_SNAPSHOT_TRIG_CROSSING_LO: read_data = snapshot_trigger_crossing[DATA_W-1:0];
      `MT_REG_SNAPSHOT_TRIG_CROSSING_HI: read_data = trigger_crossing_hi;
      `MT_REG_SNAPSHOT_SOURCE: read_data = {{(DATA_W - 1) {1'b0}}, cfg_snapshot_source};
      `MT_REG_SNAPSHOT_TRIGGER:
      read_data = {{(DATA_W - `MT_SNAPSHOT_TRIGGER_W) {1'b0}}, cfg_snapshot_trigger};
      `MT_REG_SNAPSHOT_POST: read_data = {{(DATA_W - `MT_SNAPSHOT_POST_W) {1'b0}}, cfg_snapshot_post};
      `MT_REG_SNAPSHOT_CROSSING_LO: read_data = cfg_snapshot_crossing[DATA_W-1:0];
      `MT_REG_SNAPSHOT_CROSSING_HI: read_data = crossing_hi;
      default: read_data = {DATA_W{1'b0}};
    endcase
  end

endmodule
