// Validity check of the shadow mode settings and packing table, run every cycle in two stages.
// The first stage forms each field's end and the pairwise overlap, range, payload and CRC
// alignment tests, the second reduces them to the six CHECK_STATUS bits. Writes land at phase 9
// at the latest, so the result is settled again by phase 12, ahead of the next token.
`include "mt_defs.vh"

module mt_cfg_check #(
    parameter MAX_LINKS = 13
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `MT_MODE_W-1:0] mode,
    input  wire [              `MT_LW_W-1:0] latent_width,
    input  wire [            `MT_BC_N_W-1:0] bc_n,
    input  wire [       `MT_OUT_LINKS_W-1:0] out_links,
    input  wire [             `MT_RUN_W-1:0] lock_n,
    input  wire [            `MT_LOSS_W-1:0] loss_n,
    input  wire [`MT_FIELDS*`MT_START_W-1:0] field_start,
    input  wire [            `MT_FIELDS-1:0] field_enable,
    input  wire [             `MT_CAP_W-1:0] payload_cap,
    input  wire [        `MT_AUTO_MAX_W-1:0] auto_max_cells,
    input  wire [  `MT_PATTERN_LENGTH_W-1:0] pattern_length,
    output wire [    `MT_CHECK_STATUS_W-1:0] check_status,
    output wire                              check_ok,
    output wire                              upset
);

  localparam FIELDS = `MT_FIELDS;
  localparam PAIRS = FIELDS * (FIELDS - 1) / 2;
  localparam START_W = `MT_START_W;
  localparam END_W = START_W + 1;
  localparam SINGLE_TESTS = 4;
  localparam STAGE_W = PAIRS + FIELDS + SINGLE_TESTS;
  localparam STATUS_W = `MT_CHECK_STATUS_W;

  localparam [END_W-1:0] WIDTH_HEADER = `MT_HEADER_W;
  localparam [END_W-1:0] WIDTH_TAG = `MT_CNUM_W;
  localparam [END_W-1:0] WIDTH_MODE = `MT_MODE_W;
  localparam [END_W-1:0] WIDTH_FLAGS = `MT_FLAGS_W;
  localparam [END_W-1:0] WIDTH_SUM = `MT_SCODE_W;
  localparam [END_W-1:0] WIDTH_POINTER = `MT_POINTER_W;
  localparam [END_W-1:0] WIDTH_CRC = `MT_CRC_W;
  localparam [END_W-1:0] WIDTH_REPORT = `MT_REPORT_W;
  localparam [START_W-1:0] CRC_ALIGN_MASK = `MT_CRC_ALIGN - 1;

  localparam [END_W-1:0] PAYLOAD_SUPER_CELL = `MT_STC_PAYLOAD_W;
  localparam [END_W-1:0] PAYLOAD_REPEATER = `MT_RAW_PAYLOAD_W;
  localparam [END_W-1:0] BC_PAIR_W = `MT_BC_PAIR_W;
  localparam [END_W-1:0] LATENTS = `MT_LATENTS;
  localparam [END_W-1:0] LINK_W = `MT_LINK_W;
  localparam [END_W-1:0] RECORD_EMPTY = `MT_REC_EMPTY_W;
  localparam [END_W-1:0] CODE_W = `MT_ECODE_W;
  localparam [`MT_AUTO_MAX_W-1:0] AUTO_MAX_LIMIT = `MT_CELLS;

  // Codes from MT_MODES up stay unprovided whatever the define says
  localparam MODE_CODES = 1 << `MT_MODE_W;
  localparam [MODE_CODES:0] MODES_BUILT_WIDE = ~({(MODE_CODES + 1) {1'b1}} << `MT_MODES);
  localparam [MODE_CODES-1:0] MODES_BUILT = MODES_BUILT_WIDE[MODE_CODES-1:0];
  localparam [MODE_CODES-1:0] MODES_PROVIDED = `MT_MODES_PROVIDED & MODES_BUILT;

  localparam [`MT_LW_W-1:0] LW_MIN = `MT_LW_MIN;
  localparam [`MT_LW_W-1:0] LW_MAX = `MT_LW_MAX;
  localparam [`MT_BC_N_W-1:0] BC_N_MIN = `MT_BC_N_MIN;
  localparam [`MT_BC_N_W-1:0] BC_N_MAX = `MT_BC_N_MAX;
  localparam [`MT_OUT_LINKS_W-1:0] OUT_LINKS_MIN = `MT_OUT_LINKS_MIN;
  localparam [`MT_OUT_LINKS_W-1:0] OUT_LINKS_MAX = MAX_LINKS[`MT_OUT_LINKS_W-1:0];
  localparam [`MT_RUN_W-1:0] LOCK_N_MIN = `MT_LOCK_N_MIN;
  localparam [`MT_LOSS_W-1:0] LOSS_N_MIN = `MT_LOSS_N_MIN;
  localparam [`MT_PATTERN_LENGTH_W-1:0] PATTERN_LENGTH_MAX = `MT_PATTERN_LENGTH_MAX;

  // Field extents
  wire [FIELDS*END_W-1:0] field_width;
  wire [FIELDS*END_W-1:0] field_end;
  wire [      FIELDS-1:0] field_used;
  wire [         END_W:0] link_limit;
  wire [       END_W-1:0] cap_wide;

  assign cap_wide = {{(END_W - `MT_CAP_W) {1'b0}}, payload_cap};
  assign field_width = {
    WIDTH_REPORT,
    WIDTH_CRC,
    cap_wide,
    WIDTH_POINTER,
    WIDTH_SUM,
    WIDTH_FLAGS,
    WIDTH_MODE,
    WIDTH_TAG,
    WIDTH_HEADER
  };
  assign link_limit = out_links * LINK_W;

  genvar field_i;
  genvar other_i;
  generate
    for (field_i = 0; field_i < FIELDS; field_i = field_i + 1) begin : g_end
      assign field_end[END_W*field_i+:END_W] =
          {1'b0, field_start[START_W*field_i+:START_W]} + field_width[END_W*field_i+:END_W];
      assign field_used[field_i] =
          field_enable[field_i] & (field_width[END_W*field_i+:END_W] != {END_W{1'b0}});
    end
  endgenerate

  // Pairwise overlap
  // A payload field with P = 0 covers no bit, so we let it overlap nothing.
  wire [PAIRS-1:0] pair_overlap;

  generate
    for (field_i = 0; field_i < FIELDS; field_i = field_i + 1) begin : g_first
      for (other_i = field_i + 1; other_i < FIELDS; other_i = other_i + 1) begin : g_second
        localparam PAIR = field_i * (2 * FIELDS - field_i - 1) / 2 + other_i - field_i - 1;
        assign pair_overlap[PAIR] = field_used[field_i] & field_used[other_i] &
            ({1'b0, field_start[START_W*field_i+:START_W]} < field_end[END_W*other_i+:END_W]) &
            ({1'b0, field_start[START_W*other_i+:START_W]} < field_end[END_W*field_i+:END_W]);
      end
    end
  endgenerate

  // Fields past the enabled links
  wire [FIELDS-1:0] field_outside;

  generate
    for (field_i = 0; field_i < FIELDS; field_i = field_i + 1) begin : g_outside
      assign field_outside[field_i] =
          field_enable[field_i] & ({1'b0, field_end[END_W*field_i+:END_W]} > link_limit);
    end
  endgenerate

  // Mode and ranges
  wire mode_bad;
  wire auto_mode;
  wire setting_bad;

  assign mode_bad = ~MODES_PROVIDED[mode];
  assign auto_mode = (mode == `MT_MODE_AUTO) | (mode == `MT_MODE_AUTO_B);
  assign setting_bad = (latent_width < LW_MIN) | (latent_width > LW_MAX) |
      (bc_n < BC_N_MIN) | (bc_n > BC_N_MAX) |
      (out_links < OUT_LINKS_MIN) | (out_links > OUT_LINKS_MAX) |
      (lock_n < LOCK_N_MIN) | (loss_n < LOSS_N_MIN) |
      (auto_mode & (auto_max_cells > AUTO_MAX_LIMIT)) | (pattern_length > PATTERN_LENGTH_MAX);

  // Payload width of the mode
  reg  [END_W-1:0] payload_width;
  wire [END_W-1:0] auto_record_width;
  wire             payload_bad;
  wire             record_bad;
  wire             auto_bad;
  wire             latent_mode;
  wire             mode_field_bad;

  always @* begin
    case (mode)
      `MT_MODE_ENCODER: payload_width = latent_width * LATENTS;
      `MT_MODE_THRESHOLD: payload_width = cap_wide;
      `MT_MODE_BEST_CHOICE: payload_width = bc_n * BC_PAIR_W;
      `MT_MODE_STC: payload_width = PAYLOAD_SUPER_CELL;
      `MT_MODE_REPEATER: payload_width = PAYLOAD_REPEATER;
      default: payload_width = latent_width * LATENTS;
    endcase
  end

  assign record_bad = (mode == `MT_MODE_THRESHOLD) &
      (~field_enable[`MT_FIELD_POINTER] | (cap_wide < RECORD_EMPTY));

  // The automatic modes send the longest record they may choose whole, and need the flags field
  // so that a discard, a lost link or a zero sum is never sent unmarked.
  assign auto_record_width = RECORD_EMPTY + auto_max_cells * CODE_W;
  assign auto_bad = auto_mode & (~field_enable[`MT_FIELD_FLAGS] | (auto_record_width > cap_wide));

  // Every mode that can send latents shares one payload layout, so only the mode field tells the
  // back end which network made them, or whether the frame holds a record instead.
  assign latent_mode = (mode == `MT_MODE_ENCODER) | (mode == `MT_MODE_ENCODER_B) | auto_mode;
  assign mode_field_bad = latent_mode & ~field_enable[`MT_FIELD_MODE];
  assign payload_bad = ~field_enable[`MT_FIELD_PAYLOAD] | (payload_width > cap_wide) | record_bad |
      auto_bad | mode_field_bad;

  // CRC alignment
  // The packer drops the remainder into one half of a link word, so a start off a multiple of
  // 16 would split it over two words.
  wire crc_start_bad;

  assign crc_start_bad = field_enable[`MT_FIELD_CRC] &
      ((field_start[START_W*`MT_FIELD_CRC+:START_W] & CRC_ALIGN_MASK) != {START_W{1'b0}});

  // Stage 1
  wire [STAGE_W-1:0] stage_reg;
  wire               stage_mismatch;

  mt_tmr_reg #(
      .WIDTH(STAGE_W)
  ) u_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({crc_start_bad, payload_bad, setting_bad, mode_bad, field_outside, pair_overlap}),
      .q       (stage_reg),
      .mismatch(stage_mismatch)
  );

  // Stage 2
  wire [STATUS_W-1:0] status_next;
  wire                status_mismatch;

  assign status_next[`MT_CHECK_MODE] = stage_reg[PAIRS+FIELDS];
  assign status_next[`MT_CHECK_SETTING] = stage_reg[PAIRS+FIELDS+1];
  assign status_next[`MT_CHECK_OVERLAP] = |stage_reg[PAIRS-1:0];
  assign status_next[`MT_CHECK_OUTSIDE] = |stage_reg[PAIRS+FIELDS-1:PAIRS];
  assign status_next[`MT_CHECK_PAYLOAD] = stage_reg[PAIRS+FIELDS+2];
  assign status_next[`MT_CHECK_CRC_START] = stage_reg[PAIRS+FIELDS+3];

  mt_tmr_reg #(
      .WIDTH(STATUS_W)
  ) u_status (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (status_next),
      .q       (check_status),
      .mismatch(status_mismatch)
  );

  assign check_ok = ~|check_status;
  assign upset = stage_mismatch | status_mismatch;

endmodule
