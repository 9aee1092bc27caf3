// Register bank: the shadow configuration in mt_dice_bit cells, the write path and the read mux.
// A write from the I2C target is applied in a cycle at slot phase 3 to 9 outside a commit window,
// otherwise it waits in a triplicated held-write register and is applied at the first such cycle.
// Control registers (commit and the two counter clears) are decoded here and handed out as write
// strobes. A read of a frame counter's low byte keeps its high byte for the read that follows.
`include "mt_defs.vh"

module mt_cfg_regs #(
    parameter MAX_LINKS = 13,
    parameter BUF_DEPTH = 12,
    parameter ACC_W = 16
) (
    input  wire                                              clk,
    input  wire                                              rst_n,
    input  wire                                              write_valid,
    input  wire [                   `MT_REGISTER_ADDR_W-1:0] reg_addr,
    input  wire [                        `MT_REGISTER_W-1:0] write_data,
    output reg  [                        `MT_REGISTER_W-1:0] read_data,
    input  wire [                           `MT_PHASE_W-1:0] phase,
    input  wire                                              window_hold,
    output wire                                              ctrl_write,
    output wire                                              target_lo_write,
    output wire                                              target_hi_write,
    output wire                                              clear_write,
    output wire                                              frame_clear_write,
    output wire                                              apply_valid,
    output wire [                   `MT_REGISTER_ADDR_W-1:0] apply_addr,
    output wire [                        `MT_REGISTER_W-1:0] apply_data,
    input  wire [                   `MT_COMMIT_STATUS_W-1:0] commit_status,
    input  wire [                            `MT_CNUM_W-1:0] commit_target,
    input  wire [                    `MT_CHECK_STATUS_W-1:0] check_status,
    input  wire [            `MT_COUNTERS*`MT_COUNTER_W-1:0] counter_value,
    input  wire [`MT_FRAME_COUNTERS*`MT_FRAME_COUNTER_W-1:0] frame_count,
    input  wire                                              read_take,
    input  wire [                          `MT_IN_LINKS-1:0] link_locked,
    input  wire                                              phase_locked,
    input  wire [                           `MT_ORBIT_W-1:0] orbit_count,
    output wire [                            `MT_MODE_W-1:0] shadow_mode,
    output wire [                              `MT_LW_W-1:0] shadow_latent_width,
    output wire [                            `MT_BC_N_W-1:0] shadow_bc_n,
    output wire [                       `MT_OUT_LINKS_W-1:0] shadow_out_links,
    output wire [                          `MT_IN_LINKS-1:0] shadow_link_enable,
    output wire [                             `MT_RUN_W-1:0] shadow_lock_n,
    output wire [                            `MT_LOSS_W-1:0] shadow_loss_n,
    output wire [                      `MT_TAG_OFFSET_W-1:0] shadow_tag_offset,
    output wire [                     `MT_TRAIN_COUNT_W-1:0] shadow_train_count,
    output wire [                          `MT_HEADER_W-1:0] shadow_header,
    output wire [                            `MT_LINK_W-1:0] shadow_idle_word,
    output wire [                            `MT_LINK_W-1:0] shadow_train_word,
    output wire [                `MT_FIELDS*`MT_START_W-1:0] shadow_field_start,
    output wire [                            `MT_FIELDS-1:0] shadow_field_enable,
    output wire [                             `MT_CAP_W-1:0] shadow_payload_cap,
    output wire [                        `MT_AUTO_MAX_W-1:0] shadow_auto_max_cells,
    output wire [                  `MT_CELLS*`MT_GAIN_W-1:0] shadow_gain,
    output wire [                `MT_CELLS*`MT_THRESH_W-1:0] shadow_threshold,
    output wire [         `MT_CONV_WEIGHTS*`MT_WEIGHT_W-1:0] shadow_conv_weight,
    output wire [               `MT_FILTERS*`MT_SHIFT_W-1:0] shadow_conv_shift,
    output wire [        `MT_DENSE_WEIGHTS*`MT_WEIGHT_W-1:0] shadow_dense_weight,
    output wire [               `MT_LATENTS*`MT_SCALE_W-1:0] shadow_dense_scale,
    output wire [               `MT_LATENTS*`MT_SHIFT_W-1:0] shadow_dense_shift,
    output wire [                          `MT_IN_LINKS-1:0] shadow_pattern_source,
    output wire [                  `MT_PATTERN_LENGTH_W-1:0] shadow_pattern_length,
    output wire [                    `MT_PATTERN_SLIP_W-1:0] shadow_pattern_slip,
    output wire                                              shadow_pattern_header,
    output wire [                     `MT_SHADOW_BLOCKS-1:0] shadow_mismatch,
    output wire                                              upset,
    output wire                                              capture_upset
);

  localparam ADDR_W = `MT_REGISTER_ADDR_W;
  localparam DATA_W = `MT_REGISTER_W;
  localparam INDEX_W = DATA_W;
  localparam PAGE_W = ADDR_W - INDEX_W;
  localparam ENTRY_W = 2 * DATA_W;
  localparam ENTRY_BYTES = 2;
  localparam HELD_W = 1 + ADDR_W + DATA_W;
  localparam [`MT_PHASE_W-1:0] WRITE_PHASE_FIRST = `MT_WRITE_PHASE_FIRST;
  localparam [`MT_PHASE_W-1:0] WRITE_PHASE_LAST = `MT_WRITE_PHASE_LAST;

  // Pages of the register map
  localparam [ADDR_W-1:0] STATUS_BASE = `MT_REG_ID;
  localparam [ADDR_W-1:0] SETTINGS_BASE = `MT_REG_MODE;
  localparam [ADDR_W-1:0] GAIN_BASE = `MT_REG_GAIN_BASE;
  localparam [ADDR_W-1:0] THRESHOLD_BASE = `MT_REG_THRESH_BASE;
  localparam [ADDR_W-1:0] CONV_BASE = `MT_REG_CONV_WEIGHT_BASE;
  localparam [ADDR_W-1:0] DENSE_BASE = `MT_REG_DENSE_WEIGHT_BASE;

  localparam [PAGE_W-1:0] PAGE_STATUS = STATUS_BASE[ADDR_W-1:INDEX_W];
  localparam [PAGE_W-1:0] PAGE_SETTINGS = SETTINGS_BASE[ADDR_W-1:INDEX_W];
  localparam [PAGE_W-1:0] PAGE_GAIN = GAIN_BASE[ADDR_W-1:INDEX_W];
  localparam [PAGE_W-1:0] PAGE_THRESHOLD = THRESHOLD_BASE[ADDR_W-1:INDEX_W];
  localparam [PAGE_W-1:0] PAGE_CONV = CONV_BASE[ADDR_W-1:INDEX_W];
  localparam [PAGE_W-1:0] PAGE_DENSE = DENSE_BASE[ADDR_W-1:INDEX_W];

  // Byte offsets within the settings page
  localparam MODE_BYTE = `MT_REG_MODE - `MT_REG_MODE;
  localparam LATENT_WIDTH_BYTE = `MT_REG_LATENT_WIDTH - `MT_REG_MODE;
  localparam BC_N_BYTE = `MT_REG_BC_N - `MT_REG_MODE;
  localparam OUT_LINKS_BYTE = `MT_REG_OUT_LINKS - `MT_REG_MODE;
  localparam LINK_ENABLE_BYTE = `MT_REG_LINK_ENABLE_LO - `MT_REG_MODE;
  localparam LOCK_N_BYTE = `MT_REG_LOCK_N - `MT_REG_MODE;
  localparam LOSS_N_BYTE = `MT_REG_LOSS_N - `MT_REG_MODE;
  localparam TAG_OFFSET_BYTE = `MT_REG_TAG_OFFSET - `MT_REG_MODE;
  localparam TRAIN_COUNT_BYTE = `MT_REG_TRAIN_COUNT - `MT_REG_MODE;
  localparam HEADER_BYTE = `MT_REG_HEADER - `MT_REG_MODE;
  localparam IDLE_WORD_BYTE = `MT_REG_IDLE_WORD - `MT_REG_MODE;
  localparam TRAIN_WORD_BYTE = `MT_REG_TRAIN_WORD - `MT_REG_MODE;
  localparam FIELD_BYTE = `MT_REG_FIELD_BASE - `MT_REG_MODE;
  localparam PAYLOAD_CAP_BYTE = `MT_REG_PAYLOAD_CAP - `MT_REG_MODE;
  localparam AUTO_MAX_CELLS_BYTE = `MT_REG_AUTO_MAX_CELLS - `MT_REG_MODE;
  localparam CRC_FIELD_BYTE = `MT_REG_CRC_FIELD - `MT_REG_MODE;
  localparam REPORT_FIELD_BYTE = `MT_REG_REPORT_FIELD - `MT_REG_MODE;
  localparam PATTERN_SOURCE_BYTE = `MT_REG_PATTERN_SOURCE_LO - `MT_REG_MODE;
  localparam PATTERN_LENGTH_BYTE = `MT_REG_PATTERN_LENGTH - `MT_REG_MODE;
  localparam PATTERN_SLIP_BYTE = `MT_REG_PATTERN_SLIP - `MT_REG_MODE;
  localparam PATTERN_HEADER_BYTE = `MT_REG_PATTERN_HEADER - `MT_REG_MODE;
  localparam SETTINGS_BYTES = PATTERN_HEADER_BYTE + 1;

  // A field table entry holds the start in its low bits and the enable in the top bit
  localparam FIELD_ENABLE_BIT = ENTRY_W - 1;

  // Other pages
  localparam GAIN_BYTES = ENTRY_BYTES * `MT_CELLS;
  localparam THRESHOLD_BYTES = ENTRY_BYTES * `MT_CELLS;
  localparam CONV_WEIGHT_BYTES = `MT_CONV_WEIGHTS * `MT_WEIGHT_W / DATA_W;
  localparam CONV_SHIFT_BYTE = `MT_REG_CONV_SHIFT_BASE - `MT_REG_CONV_WEIGHT_BASE;
  localparam CONV_BYTES = CONV_SHIFT_BYTE + `MT_FILTERS;
  localparam DENSE_WEIGHT_BYTES = `MT_DENSE_WEIGHTS * `MT_WEIGHT_W / DATA_W;
  localparam DENSE_SCALE_BYTE = `MT_REG_DENSE_SCALE_BASE - `MT_REG_DENSE_WEIGHT_BASE;
  localparam DENSE_SHIFT_BYTE = `MT_REG_DENSE_SHIFT_BASE - `MT_REG_DENSE_WEIGHT_BASE;
  localparam DENSE_BYTES = DENSE_SHIFT_BYTE + `MT_LATENTS;

  // Implemented bits and reset values, built over a whole page and cut to each array.
  // Field widths and reset values widen into the page on purpose, so the width lint is off here.
  /* verilator lint_off WIDTHEXPAND */
  localparam PAGE_BITS = DATA_W << INDEX_W;

  // The bytes after the seventh entry hold PAYLOAD_CAP and AUTO_MAX_CELLS, so the CRC and report
  // entries have addresses of their own behind them.
  function integer field_entry_byte;
    input integer kind;
    begin
      case (kind)
        `MT_FIELD_CRC: field_entry_byte = CRC_FIELD_BYTE;
        `MT_FIELD_REPORT: field_entry_byte = REPORT_FIELD_BYTE;
        default: field_entry_byte = FIELD_BYTE + ENTRY_BYTES * kind;
      endcase
    end
  endfunction

  function [PAGE_BITS-1:0] low_ones;
    input integer width;
    begin
      low_ones = ~({PAGE_BITS{1'b1}} << width);
    end
  endfunction

  // The same value in count registers of bytes bytes each, from byte offset on
  function [PAGE_BITS-1:0] place;
    input integer offset;
    input integer count;
    input integer bytes;
    input [PAGE_BITS-1:0] value;
    integer item;
    begin
      place = {PAGE_BITS{1'b0}};
      for (item = 0; item < count; item = item + 1) begin
        place = place | (value << (DATA_W * (offset + item * bytes)));
      end
    end
  endfunction

  localparam [PAGE_BITS-1:0] FIELD_ENABLE_ONE = {{(PAGE_BITS - 1) {1'b0}}, 1'b1} << FIELD_ENABLE_BIT;
  localparam [PAGE_BITS-1:0] FIELD_ENTRY_MASK = low_ones(`MT_START_W) | FIELD_ENABLE_ONE;
  localparam [PAGE_BITS-1:0] GAIN_ENTRY_MASK = low_ones(`MT_GAIN_W);
  localparam [PAGE_BITS-1:0] THRESH_ENTRY_MASK = low_ones(`MT_THRESH_W);
  localparam [PAGE_BITS-1:0] BYTE_MASK = low_ones(DATA_W);
  localparam [PAGE_BITS-1:0] SHIFT_MASK = low_ones(`MT_SHIFT_W);
  localparam [PAGE_BITS-1:0] SCALE_MASK = low_ones(`MT_SCALE_W);
  localparam [`MT_FIELDS-1:0] RST_FIELD_ENABLE = `MT_RST_FIELD_ENABLE;

  // Reset start and enable of field kind k, in the layout of its table entry
  function [PAGE_BITS-1:0] field_reset;
    input integer kind;
    reg [`MT_START_W-1:0] start;
    begin
      case (kind)
        `MT_FIELD_HEADER: start = `MT_RST_START_HEADER;
        `MT_FIELD_TAG: start = `MT_RST_START_TAG;
        `MT_FIELD_MODE: start = `MT_RST_START_MODE;
        `MT_FIELD_FLAGS: start = `MT_RST_START_FLAGS;
        `MT_FIELD_SUM: start = `MT_RST_START_SUM;
        `MT_FIELD_POINTER: start = `MT_RST_START_POINTER;
        `MT_FIELD_PAYLOAD: start = `MT_RST_START_PAYLOAD;
        `MT_FIELD_CRC: start = `MT_RST_START_CRC;
        default: start = `MT_RST_START_REPORT;
      endcase
      field_reset = start;
      if (RST_FIELD_ENABLE[kind]) begin
        field_reset = field_reset | FIELD_ENABLE_ONE;
      end
    end
  endfunction

  // Whole field table, implemented bits (with_values 0) or reset values (with_values 1)
  function [PAGE_BITS-1:0] field_table;
    input with_values;
    integer kind;
    begin
      field_table = {PAGE_BITS{1'b0}};
      for (kind = 0; kind < `MT_FIELDS; kind = kind + 1) begin
        if (with_values) begin
          field_table = field_table | place(field_entry_byte(kind), 1, 1, field_reset(kind));
        end else begin
          field_table = field_table | place(field_entry_byte(kind), 1, 1, FIELD_ENTRY_MASK);
        end
      end
    end
  endfunction

  // Settings page, implemented bits (with_values 0) or reset values (with_values 1)
  function [PAGE_BITS-1:0] settings_page;
    input with_values;
    reg [PAGE_BITS-1:0] page;
    begin
      if (with_values) begin
        page = place(MODE_BYTE, 1, 1, `MT_RST_MODE);
        page = page | place(LATENT_WIDTH_BYTE, 1, 1, `MT_RST_LATENT_WIDTH);
        page = page | place(BC_N_BYTE, 1, 1, `MT_RST_BC_N);
        page = page | place(OUT_LINKS_BYTE, 1, 1, `MT_RST_OUT_LINKS);
        page = page | place(LINK_ENABLE_BYTE, 1, 1, `MT_RST_LINK_ENABLE);
        page = page | place(LOCK_N_BYTE, 1, 1, `MT_RST_LOCK_N);
        page = page | place(LOSS_N_BYTE, 1, 1, `MT_RST_LOSS_N);
        page = page | place(TAG_OFFSET_BYTE, 1, 1, `MT_RST_TAG_OFFSET);
        page = page | place(TRAIN_COUNT_BYTE, 1, 1, `MT_RST_TRAIN_COUNT);
        page = page | place(HEADER_BYTE, 1, 1, `MT_RST_HEADER);
        page = page | place(IDLE_WORD_BYTE, 1, 1, `MT_RST_IDLE_WORD);
        page = page | place(TRAIN_WORD_BYTE, 1, 1, `MT_RST_TRAIN_WORD);
        page = page | field_table(1'b1);
        page = page | place(PAYLOAD_CAP_BYTE, 1, 1, `MT_RST_PAYLOAD_CAP);
        page = page | place(AUTO_MAX_CELLS_BYTE, 1, 1, `MT_RST_AUTO_MAX_CELLS);
        page = page | place(PATTERN_SOURCE_BYTE, 1, 1, `MT_RST_PATTERN_SOURCE);
        page = page | place(PATTERN_LENGTH_BYTE, 1, 1, `MT_RST_PATTERN_LENGTH);
        page = page | place(PATTERN_SLIP_BYTE, 1, 1, `MT_RST_PATTERN_SLIP);
        page = page | place(PATTERN_HEADER_BYTE, 1, 1, `MT_RST_PATTERN_HEADER);
      end else begin
        page = place(MODE_BYTE, 1, 1, low_ones(`MT_MODE_W));
        page = page | place(LATENT_WIDTH_BYTE, 1, 1, low_ones(`MT_LW_W));
        page = page | place(BC_N_BYTE, 1, 1, low_ones(`MT_BC_N_W));
        page = page | place(OUT_LINKS_BYTE, 1, 1, low_ones(`MT_OUT_LINKS_W));
        page = page | place(LINK_ENABLE_BYTE, 1, 1, low_ones(`MT_IN_LINKS));
        page = page | place(LOCK_N_BYTE, 1, 1, low_ones(`MT_RUN_W));
        page = page | place(LOSS_N_BYTE, 1, 1, low_ones(`MT_LOSS_W));
        page = page | place(TAG_OFFSET_BYTE, 1, 1, low_ones(`MT_TAG_OFFSET_W));
        page = page | place(TRAIN_COUNT_BYTE, 1, 1, low_ones(`MT_TRAIN_COUNT_W));
        page = page | place(HEADER_BYTE, 1, 1, low_ones(`MT_HEADER_W));
        page = page | place(IDLE_WORD_BYTE, 1, 1, low_ones(`MT_LINK_W));
        page = page | place(TRAIN_WORD_BYTE, 1, 1, low_ones(`MT_LINK_W));
        page = page | field_table(1'b0);
        page = page | place(PAYLOAD_CAP_BYTE, 1, 1, low_ones(`MT_CAP_W));
        page = page | place(AUTO_MAX_CELLS_BYTE, 1, 1, low_ones(`MT_AUTO_MAX_W));
        page = page | place(PATTERN_SOURCE_BYTE, 1, 1, low_ones(`MT_IN_LINKS));
        page = page | place(PATTERN_LENGTH_BYTE, 1, 1, low_ones(`MT_PATTERN_LENGTH_W));
        page = page | place(PATTERN_SLIP_BYTE, 1, 1, low_ones(`MT_PATTERN_SLIP_W));
        page = page | place(PATTERN_HEADER_BYTE, 1, 1, low_ones(1));
      end
      settings_page = page;
    end
  endfunction

  localparam [PAGE_BITS-1:0] SETTINGS_MASK_PAGE = settings_page(1'b0);
  localparam [PAGE_BITS-1:0] SETTINGS_RESET_PAGE = settings_page(1'b1);

  localparam [PAGE_BITS-1:0] GAIN_RESET_ENTRY = `MT_RST_GAIN;
  localparam [PAGE_BITS-1:0] THRESH_RESET_ENTRY = `MT_RST_THRESH;
  localparam [PAGE_BITS-1:0] SHIFT_RESET_ENTRY = `MT_RST_CONV_SHIFT;
  localparam [PAGE_BITS-1:0] SCALE_RESET_ENTRY = `MT_RST_DENSE_SCALE;
  localparam [PAGE_BITS-1:0] DENSE_SHIFT_RESET_ENTRY = `MT_RST_DENSE_SHIFT;

  localparam [PAGE_BITS-1:0] GAIN_MASK_PAGE = place(0, `MT_CELLS, ENTRY_BYTES, GAIN_ENTRY_MASK);
  localparam [PAGE_BITS-1:0] GAIN_RESET_PAGE = place(0, `MT_CELLS, ENTRY_BYTES, GAIN_RESET_ENTRY);
  localparam [PAGE_BITS-1:0] THRESHOLD_MASK_PAGE = place(
      0, `MT_CELLS, ENTRY_BYTES, THRESH_ENTRY_MASK
  );
  localparam [PAGE_BITS-1:0] THRESHOLD_RESET_PAGE = place(
      0, `MT_CELLS, ENTRY_BYTES, THRESH_RESET_ENTRY
  );

  localparam [PAGE_BITS-1:0] CONV_WEIGHT_PAGE = place(0, CONV_WEIGHT_BYTES, 1, BYTE_MASK);
  localparam [PAGE_BITS-1:0] CONV_SHIFT_PAGE = place(CONV_SHIFT_BYTE, `MT_FILTERS, 1, SHIFT_MASK);
  localparam [PAGE_BITS-1:0] CONV_MASK_PAGE = CONV_WEIGHT_PAGE | CONV_SHIFT_PAGE;
  localparam [PAGE_BITS-1:0] CONV_RESET_PAGE = place(
      CONV_SHIFT_BYTE, `MT_FILTERS, 1, SHIFT_RESET_ENTRY
  );

  localparam [PAGE_BITS-1:0] DENSE_WEIGHT_PAGE = place(0, DENSE_WEIGHT_BYTES, 1, BYTE_MASK);
  localparam [PAGE_BITS-1:0] DENSE_SCALE_PAGE = place(DENSE_SCALE_BYTE, `MT_LATENTS, 1, SCALE_MASK);
  localparam [PAGE_BITS-1:0] DENSE_SHIFT_PAGE = place(DENSE_SHIFT_BYTE, `MT_LATENTS, 1, SHIFT_MASK);
  localparam [PAGE_BITS-1:0] DENSE_MASK_PAGE = DENSE_WEIGHT_PAGE | DENSE_SCALE_PAGE | DENSE_SHIFT_PAGE;
  localparam [PAGE_BITS-1:0] DENSE_RESET_PAGE = place(
      DENSE_SCALE_BYTE, `MT_LATENTS, 1, SCALE_RESET_ENTRY
  ) | place(
      DENSE_SHIFT_BYTE, `MT_LATENTS, 1, DENSE_SHIFT_RESET_ENTRY
  );

  localparam [DATA_W*SETTINGS_BYTES-1:0] SETTINGS_MASK = SETTINGS_MASK_PAGE[DATA_W*SETTINGS_BYTES-1:0];
  localparam [DATA_W*SETTINGS_BYTES-1:0] SETTINGS_RESET = SETTINGS_RESET_PAGE[DATA_W*SETTINGS_BYTES-1:0];
  localparam [DATA_W*GAIN_BYTES-1:0] GAIN_MASK = GAIN_MASK_PAGE[DATA_W*GAIN_BYTES-1:0];
  localparam [DATA_W*GAIN_BYTES-1:0] GAIN_RESET = GAIN_RESET_PAGE[DATA_W*GAIN_BYTES-1:0];
  localparam [DATA_W*THRESHOLD_BYTES-1:0] THRESHOLD_MASK = THRESHOLD_MASK_PAGE[DATA_W*THRESHOLD_BYTES-1:0];
  localparam [DATA_W*THRESHOLD_BYTES-1:0] THRESHOLD_RESET = THRESHOLD_RESET_PAGE[DATA_W*THRESHOLD_BYTES-1:0];
  localparam [DATA_W*CONV_BYTES-1:0] CONV_MASK = CONV_MASK_PAGE[DATA_W*CONV_BYTES-1:0];
  localparam [DATA_W*CONV_BYTES-1:0] CONV_RESET = CONV_RESET_PAGE[DATA_W*CONV_BYTES-1:0];
  localparam [DATA_W*DENSE_BYTES-1:0] DENSE_MASK = DENSE_MASK_PAGE[DATA_W*DENSE_BYTES-1:0];
  localparam [DATA_W*DENSE_BYTES-1:0] DENSE_RESET = DENSE_RESET_PAGE[DATA_W*DENSE_BYTES-1:0];

  /* verilator lint_on WIDTHEXPAND */

  localparam [DATA_W-1:0] MAX_LINKS_BYTE = MAX_LINKS[DATA_W-1:0];
  localparam [DATA_W-1:0] BUF_DEPTH_BYTE = BUF_DEPTH[DATA_W-1:0];
  localparam [DATA_W-1:0] ACC_W_BYTE = ACC_W[DATA_W-1:0];

  // Held write
  wire               write_phase;
  wire               write_allowed;
  wire [ HELD_W-1:0] held_reg;
  reg  [ HELD_W-1:0] held_next;
  wire               held_valid;
  wire [ ADDR_W-1:0] held_addr;
  wire [ DATA_W-1:0] held_data;
  wire               held_mismatch;

  wire [ PAGE_W-1:0] apply_page;
  wire [INDEX_W-1:0] apply_index;

  assign write_phase = (phase >= WRITE_PHASE_FIRST) & (phase <= WRITE_PHASE_LAST);
  assign write_allowed = write_phase & ~window_hold;

  assign held_valid = held_reg[HELD_W-1];
  assign held_addr = held_reg[ADDR_W+DATA_W-1:DATA_W];
  assign held_data = held_reg[DATA_W-1:0];

  // The held write goes first, so a new write that arrives with it takes its place.
  always @* begin
    if (held_valid & ~write_allowed) begin
      held_next = held_reg;
    end else begin
      held_next = {write_valid & (held_valid | ~write_allowed), reg_addr, write_data};
    end
  end

  mt_tmr_reg #(
      .WIDTH(HELD_W)
  ) u_held (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (held_next),
      .q       (held_reg),
      .mismatch(held_mismatch)
  );

  assign apply_valid = write_allowed & (held_valid | write_valid);
  assign apply_addr = held_valid ? held_addr : reg_addr;
  assign apply_data = held_valid ? held_data : write_data;
  assign apply_page = apply_addr[ADDR_W-1:INDEX_W];
  assign apply_index = apply_addr[INDEX_W-1:0];

  assign upset = held_mismatch;

  // Control strobes
  assign ctrl_write = apply_valid & (apply_addr == `MT_REG_COMMIT_CTRL);
  assign target_lo_write = apply_valid & (apply_addr == `MT_REG_COMMIT_TARGET_LO);
  assign target_hi_write = apply_valid & (apply_addr == `MT_REG_COMMIT_TARGET_HI);
  assign clear_write = apply_valid & (apply_addr == `MT_REG_COUNTER_CLEAR);
  assign frame_clear_write = apply_valid & (apply_addr == `MT_REG_FRAME_COUNTER_CLEAR);

  // Shadow pages
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits between the fields of a page are constant 0 and only the read mux sees them
  wire [DATA_W*SETTINGS_BYTES-1:0] settings_q;
  wire [DATA_W*GAIN_BYTES-1:0] gain_q;
  wire [DATA_W*THRESHOLD_BYTES-1:0] threshold_q;
  wire [DATA_W*CONV_BYTES-1:0] conv_q;
  wire [DATA_W*DENSE_BYTES-1:0] dense_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DATA_W-1:0] settings_read;
  wire [DATA_W-1:0] gain_read;
  wire [DATA_W-1:0] threshold_read;
  wire [DATA_W-1:0] conv_read;
  wire [DATA_W-1:0] dense_read;

  mt_cfg_array #(
      .BYTES      (SETTINGS_BYTES),
      .BIT_MASK   (SETTINGS_MASK),
      .RESET_VALUE(SETTINGS_RESET)
  ) u_settings (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (apply_valid & (apply_page == PAGE_SETTINGS)),
      .write_index(apply_index),
      .write_data (apply_data),
      .read_index (reg_addr[INDEX_W-1:0]),
      .read_data  (settings_read),
      .q          (settings_q),
      .mismatch   (shadow_mismatch[0])
  );

  mt_cfg_array #(
      .BYTES      (GAIN_BYTES),
      .BIT_MASK   (GAIN_MASK),
      .RESET_VALUE(GAIN_RESET)
  ) u_gain (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (apply_valid & (apply_page == PAGE_GAIN)),
      .write_index(apply_index),
      .write_data (apply_data),
      .read_index (reg_addr[INDEX_W-1:0]),
      .read_data  (gain_read),
      .q          (gain_q),
      .mismatch   (shadow_mismatch[1])
  );

  mt_cfg_array #(
      .BYTES      (THRESHOLD_BYTES),
      .BIT_MASK   (THRESHOLD_MASK),
      .RESET_VALUE(THRESHOLD_RESET)
  ) u_threshold (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (apply_valid & (apply_page == PAGE_THRESHOLD)),
      .write_index(apply_index),
      .write_data (apply_data),
      .read_index (reg_addr[INDEX_W-1:0]),
      .read_data  (threshold_read),
      .q          (threshold_q),
      .mismatch   (shadow_mismatch[2])
  );

  mt_cfg_array #(
      .BYTES      (CONV_BYTES),
      .BIT_MASK   (CONV_MASK),
      .RESET_VALUE(CONV_RESET)
  ) u_conv (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (apply_valid & (apply_page == PAGE_CONV)),
      .write_index(apply_index),
      .write_data (apply_data),
      .read_index (reg_addr[INDEX_W-1:0]),
      .read_data  (conv_read),
      .q          (conv_q),
      .mismatch   (shadow_mismatch[3])
  );

  mt_cfg_array #(
      .BYTES      (DENSE_BYTES),
      .BIT_MASK   (DENSE_MASK),
      .RESET_VALUE(DENSE_RESET)
  ) u_dense (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (apply_valid & (apply_page == PAGE_DENSE)),
      .write_index(apply_index),
      .write_data (apply_data),
      .read_index (reg_addr[INDEX_W-1:0]),
      .read_data  (dense_read),
      .q          (dense_q),
      .mismatch   (shadow_mismatch[4])
  );

  // Settings fields
  assign shadow_mode = settings_q[DATA_W*MODE_BYTE+:`MT_MODE_W];
  assign shadow_latent_width = settings_q[DATA_W*LATENT_WIDTH_BYTE+:`MT_LW_W];
  assign shadow_bc_n = settings_q[DATA_W*BC_N_BYTE+:`MT_BC_N_W];
  assign shadow_out_links = settings_q[DATA_W*OUT_LINKS_BYTE+:`MT_OUT_LINKS_W];
  assign shadow_link_enable = settings_q[DATA_W*LINK_ENABLE_BYTE+:`MT_IN_LINKS];
  assign shadow_lock_n = settings_q[DATA_W*LOCK_N_BYTE+:`MT_RUN_W];
  assign shadow_loss_n = settings_q[DATA_W*LOSS_N_BYTE+:`MT_LOSS_W];
  assign shadow_tag_offset = settings_q[DATA_W*TAG_OFFSET_BYTE+:`MT_TAG_OFFSET_W];
  assign shadow_train_count = settings_q[DATA_W*TRAIN_COUNT_BYTE+:`MT_TRAIN_COUNT_W];
  assign shadow_header = settings_q[DATA_W*HEADER_BYTE+:`MT_HEADER_W];
  assign shadow_idle_word = settings_q[DATA_W*IDLE_WORD_BYTE+:`MT_LINK_W];
  assign shadow_train_word = settings_q[DATA_W*TRAIN_WORD_BYTE+:`MT_LINK_W];
  assign shadow_payload_cap = settings_q[DATA_W*PAYLOAD_CAP_BYTE+:`MT_CAP_W];
  assign shadow_auto_max_cells = settings_q[DATA_W*AUTO_MAX_CELLS_BYTE+:`MT_AUTO_MAX_W];
  assign shadow_pattern_source = settings_q[DATA_W*PATTERN_SOURCE_BYTE+:`MT_IN_LINKS];
  assign shadow_pattern_length = settings_q[DATA_W*PATTERN_LENGTH_BYTE+:`MT_PATTERN_LENGTH_W];
  assign shadow_pattern_slip = settings_q[DATA_W*PATTERN_SLIP_BYTE+:`MT_PATTERN_SLIP_W];
  assign shadow_pattern_header = settings_q[DATA_W*PATTERN_HEADER_BYTE];

  genvar item_i;
  generate
    for (item_i = 0; item_i < `MT_FIELDS; item_i = item_i + 1) begin : g_field
      localparam ENTRY_BYTE = field_entry_byte(item_i);

      assign shadow_field_start[`MT_START_W*item_i+:`MT_START_W] =
          settings_q[DATA_W*ENTRY_BYTE+:`MT_START_W];
      assign shadow_field_enable[item_i] = settings_q[DATA_W*ENTRY_BYTE+FIELD_ENABLE_BIT];
    end

    for (item_i = 0; item_i < `MT_CELLS; item_i = item_i + 1) begin : g_cell
      assign shadow_gain[`MT_GAIN_W*item_i+:`MT_GAIN_W] = gain_q[ENTRY_W*item_i+:`MT_GAIN_W];
      assign shadow_threshold[`MT_THRESH_W*item_i+:`MT_THRESH_W] =
          threshold_q[ENTRY_W*item_i+:`MT_THRESH_W];
    end

    for (item_i = 0; item_i < `MT_FILTERS; item_i = item_i + 1) begin : g_filter
      assign shadow_conv_shift[`MT_SHIFT_W*item_i+:`MT_SHIFT_W] =
          conv_q[DATA_W*(CONV_SHIFT_BYTE+item_i)+:`MT_SHIFT_W];
    end

    for (item_i = 0; item_i < `MT_LATENTS; item_i = item_i + 1) begin : g_latent
      assign shadow_dense_scale[`MT_SCALE_W*item_i+:`MT_SCALE_W] =
          dense_q[DATA_W*(DENSE_SCALE_BYTE+item_i)+:`MT_SCALE_W];
      assign shadow_dense_shift[`MT_SHIFT_W*item_i+:`MT_SHIFT_W] =
          dense_q[DATA_W*(DENSE_SHIFT_BYTE+item_i)+:`MT_SHIFT_W];
    end
  endgenerate

  assign shadow_conv_weight  = conv_q[DATA_W*CONV_WEIGHT_BYTES-1:0];
  assign shadow_dense_weight = dense_q[DATA_W*DENSE_WEIGHT_BYTES-1:0];

  // Frame counter captures
  localparam FRAME_COUNTERS = `MT_FRAME_COUNTERS;
  localparam FRAME_COUNT_W = `MT_FRAME_COUNTER_W;

  function [ADDR_W-1:0] frame_low_address;
    input integer counter;
    begin
      case (counter)
        `MT_FRAME_CLEAR_LINK_ERR: frame_low_address = `MT_REG_LINK_ERR_FRAMES_LO;
        `MT_FRAME_CLEAR_ZERO_SUM: frame_low_address = `MT_REG_ZERO_SUM_FRAMES_LO;
        `MT_FRAME_CLEAR_TRUNC: frame_low_address = `MT_REG_TRUNC_FRAMES_LO;
        `MT_FRAME_CLEAR_STROBE_ERR: frame_low_address = `MT_REG_STROBE_ERR_FRAMES_LO;
        default: frame_low_address = `MT_REG_CRC_MISMATCH_LO;
      endcase
    end
  endfunction

  wire [DATA_W*FRAME_COUNTERS-1:0] frame_low;
  wire [DATA_W*FRAME_COUNTERS-1:0] frame_high;
  wire [DATA_W*FRAME_COUNTERS-1:0] capture_q;
  wire [       FRAME_COUNTERS-1:0] capture_mismatch;

  genvar counter_i;
  generate
    for (counter_i = 0; counter_i < FRAME_COUNTERS; counter_i = counter_i + 1) begin : g_capture
      localparam [ADDR_W-1:0] LOW_ADDRESS = frame_low_address(counter_i);

      assign frame_low[DATA_W*counter_i+:DATA_W] = frame_count[FRAME_COUNT_W*counter_i+:DATA_W];
      assign frame_high[DATA_W*counter_i+:DATA_W] =
          frame_count[FRAME_COUNT_W*counter_i+DATA_W+:DATA_W];

      // The high byte is taken in the cycle the low byte leaves for the I2C target, from the
      // same count, so a count that moves between the two reads cannot tear the value.
      mt_tmr_reg #(
          .WIDTH(DATA_W)
      ) u_capture (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (read_take & (reg_addr == LOW_ADDRESS)),
          .d       (frame_high[DATA_W*counter_i+:DATA_W]),
          .q       (capture_q[DATA_W*counter_i+:DATA_W]),
          .mismatch(capture_mismatch[counter_i])
      );
    end
  endgenerate

  assign capture_upset = |capture_mismatch;

  // Status bytes
  wire [ENTRY_W-1:0] target_bytes;
  wire [ENTRY_W-1:0] locked_bytes;
  wire [ DATA_W-1:0] commit_status_byte;
  wire [ DATA_W-1:0] check_status_byte;
  wire [ DATA_W-1:0] time_status_byte;

  assign target_bytes = {{(ENTRY_W - `MT_CNUM_W) {1'b0}}, commit_target};
  assign locked_bytes = {{(ENTRY_W - `MT_IN_LINKS) {1'b0}}, link_locked};
  assign commit_status_byte = {{(DATA_W - `MT_COMMIT_STATUS_W) {1'b0}}, commit_status};
  assign check_status_byte = {{(DATA_W - `MT_CHECK_STATUS_W) {1'b0}}, check_status};
  assign time_status_byte = {{(DATA_W - 1) {1'b0}}, phase_locked};

  // Status page read
  reg [DATA_W-1:0] status_read;
  always @* begin
    case (reg_addr)
      `MT_REG_ID: status_read = `MT_ID_VALUE;
      `MT_REG_REVISION: status_read = `MT_REVISION_VALUE;
      `MT_REG_MAX_LINKS: status_read = MAX_LINKS_BYTE;
      `MT_REG_BUF_DEPTH: status_read = BUF_DEPTH_BYTE;
      `MT_REG_ACC_W: status_read = ACC_W_BYTE;
      `MT_REG_COMMIT_TARGET_LO: status_read = target_bytes[0+:DATA_W];
      `MT_REG_COMMIT_TARGET_HI: status_read = target_bytes[DATA_W+:DATA_W];
      `MT_REG_COMMIT_STATUS: status_read = commit_status_byte;
      `MT_REG_CHECK_STATUS: status_read = check_status_byte;
      `MT_REG_STROBE_ERR_COUNT: status_read = counter_value[DATA_W*`MT_CLEAR_STROBE_ERR+:DATA_W];
      `MT_REG_FCMD_INVALID_COUNT:
      status_read = counter_value[DATA_W*`MT_CLEAR_FCMD_INVALID+:DATA_W];
      `MT_REG_OFF_WRAP_COUNT: status_read = counter_value[DATA_W*`MT_CLEAR_OFF_WRAP+:DATA_W];
      `MT_REG_TAG_MISMATCH_COUNT:
      status_read = counter_value[DATA_W*`MT_CLEAR_TAG_MISMATCH+:DATA_W];
      `MT_REG_UPSET_CONFIG_COUNT:
      status_read = counter_value[DATA_W*`MT_CLEAR_UPSET_CONFIG+:DATA_W];
      `MT_REG_UPSET_CONTROL_COUNT:
      status_read = counter_value[DATA_W*`MT_CLEAR_UPSET_CONTROL+:DATA_W];
      `MT_REG_LINK_LOCKED_LO: status_read = locked_bytes[0+:DATA_W];
      `MT_REG_LINK_LOCKED_HI: status_read = locked_bytes[DATA_W+:DATA_W];
      `MT_REG_ORBIT_COUNT: status_read = orbit_count;
      `MT_REG_TIME_STATUS: status_read = time_status_byte;
      `MT_REG_LINK_ERR_FRAMES_LO: status_read = frame_low[DATA_W*`MT_FRAME_CLEAR_LINK_ERR+:DATA_W];
      `MT_REG_LINK_ERR_FRAMES_HI: status_read = capture_q[DATA_W*`MT_FRAME_CLEAR_LINK_ERR+:DATA_W];
      `MT_REG_ZERO_SUM_FRAMES_LO: status_read = frame_low[DATA_W*`MT_FRAME_CLEAR_ZERO_SUM+:DATA_W];
      `MT_REG_ZERO_SUM_FRAMES_HI: status_read = capture_q[DATA_W*`MT_FRAME_CLEAR_ZERO_SUM+:DATA_W];
      `MT_REG_TRUNC_FRAMES_LO: status_read = frame_low[DATA_W*`MT_FRAME_CLEAR_TRUNC+:DATA_W];
      `MT_REG_TRUNC_FRAMES_HI: status_read = capture_q[DATA_W*`MT_FRAME_CLEAR_TRUNC+:DATA_W];
      `MT_REG_STROBE_ERR_FRAMES_LO:
      status_read = frame_low[DATA_W*`MT_FRAME_CLEAR_STROBE_ERR+:DATA_W];
      `MT_REG_STROBE_ERR_FRAMES_HI:
      status_read = capture_q[DATA_W*`MT_FRAME_CLEAR_STROBE_ERR+:DATA_W];
      `MT_REG_CRC_MISMATCH_LO: status_read = frame_low[DATA_W*`MT_FRAME_CLEAR_CRC_MISMATCH+:DATA_W];
      `MT_REG_CRC_MISMATCH_HI: status_read = capture_q[DATA_W*`MT_FRAME_CLEAR_CRC_MISMATCH+:DATA_W];
      default: status_read = {DATA_W{1'b0}};
    endcase
  end

  // Page select
  always @* begin
    case (reg_addr[ADDR_W-1:INDEX_W])
      PAGE_STATUS: read_data = status_read;
      PAGE_SETTINGS: read_data = settings_read;
      PAGE_GAIN: read_data = gain_read;
      PAGE_THRESHOLD: read_data = threshold_read;
      PAGE_CONV: read_data = conv_read;
      PAGE_DENSE: read_data = dense_read;
      default: read_data = {DATA_W{1'b0}};
    endcase
  end

endmodule
