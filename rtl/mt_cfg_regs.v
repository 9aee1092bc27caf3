// Register bank: the shadow configuration in mt_dice_bit cells, the write path and the read mux.
// A write from the I2C target is applied in a cycle at slot phase 3 to 9 outside a commit window,
// otherwise it waits in a triplicated held-write register and is applied at the first such cycle.
// Control registers (commit and counter clear) are decoded here and handed out as write strobes.
`include "mt_defs.vh"

module mt_cfg_regs #(
    parameter MAX_LINKS = 13,
    parameter BUF_DEPTH = 12,
    parameter ACC_W = 16
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          write_valid,
    input  wire [  15:0] reg_addr,
    input  wire [   7:0] write_data,
    output reg  [   7:0] read_data,
    input  wire [   3:0] phase,
    input  wire          window_hold,
    output wire          ctrl_write,
    output wire          target_lo_write,
    output wire          target_hi_write,
    output wire          clear_write,
    output wire [   7:0] apply_data,
    input  wire [   5:0] commit_status,
    input  wire [  11:0] commit_target,
    input  wire [   4:0] check_status,
    input  wire [  47:0] counter_value,
    input  wire [  11:0] link_locked,
    input  wire          phase_locked,
    input  wire [   7:0] orbit_count,
    output wire [   2:0] shadow_mode,
    output wire [   3:0] shadow_latent_width,
    output wire [   4:0] shadow_bc_n,
    output wire [   3:0] shadow_out_links,
    output wire [  11:0] shadow_link_enable,
    output wire [   2:0] shadow_lock_n,
    output wire [   2:0] shadow_loss_n,
    output wire [   3:0] shadow_tag_offset,
    output wire [   7:0] shadow_train_count,
    output wire [   7:0] shadow_header,
    output wire [  31:0] shadow_idle_word,
    output wire [  31:0] shadow_train_word,
    output wire [  62:0] shadow_field_start,
    output wire [   6:0] shadow_field_enable,
    output wire [   8:0] shadow_payload_cap,
    output wire [ 527:0] shadow_gain,
    output wire [ 575:0] shadow_threshold,
    output wire [ 431:0] shadow_conv_weight,
    output wire [  31:0] shadow_conv_shift,
    output wire [1023:0] shadow_dense_weight,
    output wire [  63:0] shadow_dense_scale,
    output wire [  63:0] shadow_dense_shift,
    output wire [   4:0] shadow_mismatch,
    output wire          upset
);

  localparam ADDR_W = 16;
  localparam DATA_W = 8;
  localparam HELD_W = 1 + ADDR_W + DATA_W;
  localparam [3:0] WRITE_PHASE_FIRST = 4'd3;
  localparam [3:0] WRITE_PHASE_LAST = 4'd9;

  // Pages of the register map
  localparam [7:0] PAGE_STATUS = 8'h00;
  localparam [7:0] PAGE_SETTINGS = 8'h01;
  localparam [7:0] PAGE_GAIN = 8'h02;
  localparam [7:0] PAGE_THRESHOLD = 8'h03;
  localparam [7:0] PAGE_CONV = 8'h04;
  localparam [7:0] PAGE_DENSE = 8'h05;

  localparam SETTINGS_BYTES = 48;
  localparam GAIN_BYTES = 2 * `MT_CELLS;
  localparam THRESHOLD_BYTES = 2 * `MT_CELLS;
  localparam CONV_BYTES = 72;
  localparam DENSE_BYTES = 160;

  localparam CONV_WEIGHT_BYTES = 54;
  localparam CONV_SHIFT_BYTE = 8'h40;
  localparam DENSE_WEIGHT_BYTES = 128;
  localparam DENSE_SCALE_BYTE = 8'h80;
  localparam DENSE_SHIFT_BYTE = 8'h90;
  localparam FIELD_BYTE = 8'h20;
  localparam PAYLOAD_CAP_BYTE = 8'h2E;

  localparam [11:0] RST_LINK_ENABLE = `MT_RST_LINK_ENABLE;
  localparam [8:0] RST_PAYLOAD_CAP = `MT_RST_PAYLOAD_CAP;
  localparam [6:0] RST_FIELD_ENABLE = `MT_RST_FIELD_ENABLE;

  // Settings page, byte 0x2F first
  localparam [8*SETTINGS_BYTES-1:0] SETTINGS_MASK = {
    8'h01,
    8'hFF,
    {`MT_FIELDS{8'h81, 8'hFF}},
    {12{8'h00}},
    {4{8'hFF}},
    {4{8'hFF}},
    8'h00,
    8'hFF,
    8'hFF,
    8'h0F,
    8'h07,
    8'h07,
    8'h0F,
    8'hFF,
    8'h0F,
    8'h1F,
    8'h0F,
    8'h07
  };

  localparam [8*SETTINGS_BYTES-1:0] SETTINGS_RESET = {
    {7'd0, RST_PAYLOAD_CAP},
    {RST_FIELD_ENABLE[`MT_FIELD_PAYLOAD], 6'd0, `MT_RST_START_PAYLOAD},
    {RST_FIELD_ENABLE[`MT_FIELD_POINTER], 6'd0, `MT_RST_START_POINTER},
    {RST_FIELD_ENABLE[`MT_FIELD_SUM], 6'd0, `MT_RST_START_SUM},
    {RST_FIELD_ENABLE[`MT_FIELD_FLAGS], 6'd0, `MT_RST_START_FLAGS},
    {RST_FIELD_ENABLE[`MT_FIELD_MODE], 6'd0, `MT_RST_START_MODE},
    {RST_FIELD_ENABLE[`MT_FIELD_TAG], 6'd0, `MT_RST_START_TAG},
    {RST_FIELD_ENABLE[`MT_FIELD_HEADER], 6'd0, `MT_RST_START_HEADER},
    {12{8'h00}},
    `MT_RST_TRAIN_WORD,
    `MT_RST_IDLE_WORD,
    8'h00,
    `MT_RST_HEADER,
    `MT_RST_TRAIN_COUNT,
    {4'd0, `MT_RST_TAG_OFFSET},
    {5'd0, `MT_RST_LOSS_N},
    {5'd0, `MT_RST_LOCK_N},
    {4'd0, RST_LINK_ENABLE[11:8]},
    RST_LINK_ENABLE[7:0],
    {4'd0, `MT_RST_OUT_LINKS},
    {3'd0, `MT_RST_BC_N},
    {4'd0, `MT_RST_LATENT_WIDTH},
    {5'd0, `MT_RST_MODE}
  };

  localparam [8*GAIN_BYTES-1:0] GAIN_MASK = {`MT_CELLS{16'h07FF}};
  localparam [8*GAIN_BYTES-1:0] GAIN_RESET = {`MT_CELLS{5'd0, `MT_RST_GAIN}};
  localparam [8*THRESHOLD_BYTES-1:0] THRESHOLD_MASK = {`MT_CELLS{16'h0FFF}};
  localparam [8*THRESHOLD_BYTES-1:0] THRESHOLD_RESET = {`MT_CELLS{4'd0, `MT_RST_THRESH}};

  localparam [8*CONV_BYTES-1:0] CONV_MASK = {
    {`MT_FILTERS{8'h0F}}, {10{8'h00}}, {CONV_WEIGHT_BYTES{8'hFF}}
  };
  localparam [8*CONV_BYTES-1:0] CONV_RESET = {
    {`MT_FILTERS{4'd0, `MT_RST_CONV_SHIFT}}, {10{8'h00}}, {CONV_WEIGHT_BYTES{8'h00}}
  };
  localparam [8*DENSE_BYTES-1:0] DENSE_MASK = {
    {2 * `MT_LATENTS{8'h0F}}, {DENSE_WEIGHT_BYTES{8'hFF}}
  };
  localparam [8*DENSE_BYTES-1:0] DENSE_RESET = {
    {`MT_LATENTS{4'd0, `MT_RST_DENSE_SHIFT}},
    {`MT_LATENTS{4'd0, `MT_RST_DENSE_SCALE}},
    {DENSE_WEIGHT_BYTES{8'h00}}
  };

  localparam [7:0] MAX_LINKS_BYTE = MAX_LINKS[7:0];
  localparam [7:0] BUF_DEPTH_BYTE = BUF_DEPTH[7:0];
  localparam [7:0] ACC_W_BYTE = ACC_W[7:0];

  // Held write
  wire              write_phase;
  wire              write_allowed;
  wire [HELD_W-1:0] held_reg;
  reg  [HELD_W-1:0] held_next;
  wire              held_valid;
  wire [ADDR_W-1:0] held_addr;
  wire [DATA_W-1:0] held_data;
  wire              held_mismatch;

  wire              apply_valid;
  wire [ADDR_W-1:0] apply_addr;
  wire [       7:0] apply_page;
  wire [       7:0] apply_index;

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
  assign apply_page = apply_addr[15:8];
  assign apply_index = apply_addr[7:0];

  assign upset = held_mismatch;

  // Control strobes
  assign ctrl_write = apply_valid & (apply_addr == `MT_REG_COMMIT_CTRL);
  assign target_lo_write = apply_valid & (apply_addr == `MT_REG_COMMIT_TARGET_LO);
  assign target_hi_write = apply_valid & (apply_addr == `MT_REG_COMMIT_TARGET_HI);
  assign clear_write = apply_valid & (apply_addr == `MT_REG_COUNTER_CLEAR);

  // Shadow pages
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits between the fields of a page are constant 0 and only the read mux sees them
  wire [8*SETTINGS_BYTES-1:0] settings_q;
  wire [8*GAIN_BYTES-1:0] gain_q;
  wire [8*THRESHOLD_BYTES-1:0] threshold_q;
  wire [8*CONV_BYTES-1:0] conv_q;
  wire [8*DENSE_BYTES-1:0] dense_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [7:0] settings_read;
  wire [7:0] gain_read;
  wire [7:0] threshold_read;
  wire [7:0] conv_read;
  wire [7:0] dense_read;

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
      .read_index (reg_addr[7:0]),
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
      .read_index (reg_addr[7:0]),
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
      .read_index (reg_addr[7:0]),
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
      .read_index (reg_addr[7:0]),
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
      .read_index (reg_addr[7:0]),
      .read_data  (dense_read),
      .q          (dense_q),
      .mismatch   (shadow_mismatch[4])
  );

  // Settings fields
  assign shadow_mode = settings_q[8*(`MT_REG_MODE-`MT_REG_MODE)+:3];
  assign shadow_latent_width = settings_q[8*(`MT_REG_LATENT_WIDTH-`MT_REG_MODE)+:4];
  assign shadow_bc_n = settings_q[8*(`MT_REG_BC_N-`MT_REG_MODE)+:5];
  assign shadow_out_links = settings_q[8*(`MT_REG_OUT_LINKS-`MT_REG_MODE)+:4];
  assign shadow_link_enable = settings_q[8*(`MT_REG_LINK_ENABLE_LO-`MT_REG_MODE)+:12];
  assign shadow_lock_n = settings_q[8*(`MT_REG_LOCK_N-`MT_REG_MODE)+:3];
  assign shadow_loss_n = settings_q[8*(`MT_REG_LOSS_N-`MT_REG_MODE)+:3];
  assign shadow_tag_offset = settings_q[8*(`MT_REG_TAG_OFFSET-`MT_REG_MODE)+:4];
  assign shadow_train_count = settings_q[8*(`MT_REG_TRAIN_COUNT-`MT_REG_MODE)+:8];
  assign shadow_header = settings_q[8*(`MT_REG_HEADER-`MT_REG_MODE)+:8];
  assign shadow_idle_word = settings_q[8*(`MT_REG_IDLE_WORD-`MT_REG_MODE)+:32];
  assign shadow_train_word = settings_q[8*(`MT_REG_TRAIN_WORD-`MT_REG_MODE)+:32];
  assign shadow_payload_cap = settings_q[8*PAYLOAD_CAP_BYTE+:9];

  genvar item_i;
  generate
    for (item_i = 0; item_i < `MT_FIELDS; item_i = item_i + 1) begin : g_field
      assign shadow_field_start[`MT_START_W*item_i+:`MT_START_W] =
          settings_q[8*(FIELD_BYTE+2*item_i)+:`MT_START_W];
      assign shadow_field_enable[item_i] = settings_q[8*(FIELD_BYTE+2*item_i)+15];
    end

    for (item_i = 0; item_i < `MT_CELLS; item_i = item_i + 1) begin : g_cell
      assign shadow_gain[`MT_GAIN_W*item_i+:`MT_GAIN_W] = gain_q[16*item_i+:`MT_GAIN_W];
      assign shadow_threshold[`MT_THRESH_W*item_i+:`MT_THRESH_W] =
          threshold_q[16*item_i+:`MT_THRESH_W];
    end

    for (item_i = 0; item_i < `MT_FILTERS; item_i = item_i + 1) begin : g_filter
      assign shadow_conv_shift[`MT_SHIFT_W*item_i+:`MT_SHIFT_W] =
          conv_q[8*(CONV_SHIFT_BYTE+item_i)+:`MT_SHIFT_W];
    end

    for (item_i = 0; item_i < `MT_LATENTS; item_i = item_i + 1) begin : g_latent
      assign shadow_dense_scale[`MT_SCALE_W*item_i+:`MT_SCALE_W] =
          dense_q[8*(DENSE_SCALE_BYTE+item_i)+:`MT_SCALE_W];
      assign shadow_dense_shift[`MT_SHIFT_W*item_i+:`MT_SHIFT_W] =
          dense_q[8*(DENSE_SHIFT_BYTE+item_i)+:`MT_SHIFT_W];
    end
  endgenerate

  assign shadow_conv_weight  = conv_q[8*CONV_WEIGHT_BYTES-1:0];
  assign shadow_dense_weight = dense_q[8*DENSE_WEIGHT_BYTES-1:0];

  // Status page read
  reg [7:0] status_read;
  always @* begin
    case (reg_addr)
      `MT_REG_ID: status_read = `MT_ID_VALUE;
      `MT_REG_REVISION: status_read = `MT_REVISION_VALUE;
      `MT_REG_MAX_LINKS: status_read = MAX_LINKS_BYTE;
      `MT_REG_BUF_DEPTH: status_read = BUF_DEPTH_BYTE;
      `MT_REG_ACC_W: status_read = ACC_W_BYTE;
      `MT_REG_COMMIT_TARGET_LO: status_read = commit_target[7:0];
      `MT_REG_COMMIT_TARGET_HI: status_read = {4'd0, commit_target[11:8]};
      `MT_REG_COMMIT_STATUS: status_read = {2'd0, commit_status};
      `MT_REG_CHECK_STATUS: status_read = {3'd0, check_status};
      `MT_REG_STROBE_ERR_COUNT: status_read = counter_value[7:0];
      `MT_REG_FCMD_INVALID_COUNT: status_read = counter_value[15:8];
      `MT_REG_OFF_WRAP_COUNT: status_read = counter_value[23:16];
      `MT_REG_TAG_MISMATCH_COUNT: status_read = counter_value[31:24];
      `MT_REG_UPSET_CONFIG_COUNT: status_read = counter_value[39:32];
      `MT_REG_UPSET_CONTROL_COUNT: status_read = counter_value[47:40];
      `MT_REG_LINK_LOCKED_LO: status_read = link_locked[7:0];
      `MT_REG_LINK_LOCKED_HI: status_read = {4'd0, link_locked[11:8]};
      `MT_REG_ORBIT_COUNT: status_read = orbit_count;
      `MT_REG_TIME_STATUS: status_read = {7'd0, phase_locked};
      default: status_read = 8'h00;
    endcase
  end

  // Page select
  always @* begin
    case (reg_addr[15:8])
      PAGE_STATUS: read_data = status_read;
      PAGE_SETTINGS: read_data = settings_read;
      PAGE_GAIN: read_data = gain_read;
      PAGE_THRESHOLD: read_data = threshold_read;
      PAGE_CONV: read_data = conv_read;
      PAGE_DENSE: read_data = dense_read;
      default: read_data = 8'h00;
    endcase
  end

endmodule
