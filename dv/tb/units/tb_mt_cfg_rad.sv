// Unit testbench of the configuration and radiation unit
`include "mt_defs.vh"

module tb_mt_cfg_rad;

  localparam int MAX_LINKS = 6;
  localparam int BUF_DEPTH = 9;
  localparam int ACC_W = 18;
  localparam int L = 64;
  localparam int SLOT = 13;
  localparam int CROSSINGS = 3564;
  localparam int SEED = 20261;
  localparam int RANDOM_ACTIONS = 120;

  localparam logic [2:0] I2C_LOW = 3'd5;
  localparam logic [6:0] DEVICE = {4'b1100, I2C_LOW};

  // Copy positions of the groups
  localparam int POS_PATTERN = 1;
  localparam int POS_ALIGN = 2;
  localparam int POS_TAG = 4;
  localparam int POS_CALIB = 4;
  localparam int POS_SELECT = 19;
  localparam int POS_CONV = 37;
  localparam int POS_DENSE = 49;
  localparam int POS_PACK = 58;
  localparam int POS_BUFFER = 58;
  localparam int WINDOW_LAST = 57;

  // Register addresses used by name
  localparam logic [15:0] A_COMMIT_CTRL = 16'h0010;
  localparam logic [15:0] A_TARGET_LO = 16'h0011;
  localparam logic [15:0] A_COMMIT_STATUS = 16'h0013;
  localparam logic [15:0] A_CHECK_STATUS = 16'h0014;
  localparam logic [15:0] A_COUNTER_CLEAR = 16'h0018;
  localparam logic [15:0] A_STROBE_ERR = 16'h0019;
  localparam logic [15:0] A_UPSET_CONFIG = 16'h001D;
  localparam logic [15:0] A_UPSET_CONTROL = 16'h001E;
  localparam logic [15:0] A_HEADER = 16'h010A;
  localparam logic [15:0] A_FIELD_BASE = 16'h0120;
  localparam logic [15:0] A_PAYLOAD_CAP = 16'h012E;
  localparam logic [15:0] A_AUTO_MAX_CELLS = 16'h0130;
  localparam logic [15:0] A_CRC_FIELD = 16'h0132;
  localparam logic [15:0] A_REPORT_FIELD = 16'h0134;
  localparam logic [15:0] A_FRAME_CLEAR = 16'h0027;
  localparam logic [15:0] A_FRAMES = 16'h0028;
  localparam logic [15:0] A_GEN_ERROR = 16'h001F;
  localparam logic [15:0] A_PATTERN_STATUS = 16'h0024;
  localparam logic [15:0] A_SNAPSHOT_CTRL = 16'h0040;
  localparam logic [15:0] A_SNAPSHOT_STATUS = 16'h0041;
  localparam logic [15:0] A_SNAPSHOT_SOURCE = 16'h0048;
  localparam logic [15:0] A_PATTERN_SOURCE = 16'h0138;
  localparam logic [15:0] A_PATTERN_LENGTH = 16'h013A;
  localparam logic [15:0] A_PATTERN_WINDOW = 16'h0800;
  localparam logic [15:0] A_SNAPSHOT_WINDOW = 16'h1000;
  localparam int COUNTERS = 7;
  localparam int FRAME_COUNTERS = 5;
  localparam int FRAME_COUNT_MAX = 65535;
  localparam int CRC = 7;
  localparam int REPORT = 8;
  localparam int FIELDS = 9;
  localparam int REGIONS = 4;

  // Modes that pass the mode test in this build
  localparam logic [7:0] MODES_PROVIDED = `MT_MODES_PROVIDED;

  function automatic logic mode_provided(input logic [2:0] mode);
    return MODES_PROVIDED[mode];
  endfunction

  // CHECK_STATUS bit 0 for a mode
  function automatic logic [7:0] mode_bit(input logic [2:0] mode);
    return {7'd0, !mode_provided(mode)};
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  // Time base stand-in: a token every 13 cycles from the first cycle after reset
  logic [3:0] phase;
  logic [L:1] tok_line;
  logic [L:1] commit_line;
  logic [11:0] cnum_next;
  logic xreset_request = 1'b0;
  logic tok_start;
  logic tok_crossing_reset;
  logic [L:0] tok_valid;
  logic [L:0] tok_commit;
  logic commit_fire;

  assign tok_start = rst_n && (phase == 4'd0);
  assign tok_crossing_reset = tok_start && xreset_request;
  assign tok_valid = {tok_line, tok_start};
  assign tok_commit = {commit_line, commit_fire};

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 4'd0;
      tok_line <= '0;
      commit_line <= '0;
      cnum_next <= 12'd0;
    end else begin
      phase <= (phase == SLOT - 1) ? 4'd0 : phase + 4'd1;
      tok_line <= {tok_line[L-1:1], tok_start};
      commit_line <= {commit_line[L-1:1], commit_fire};
      if (tok_start) begin
        if (tok_crossing_reset) cnum_next <= 12'd1;
        else cnum_next <= (cnum_next == CROSSINGS - 1) ? 12'd0 : cnum_next + 12'd1;
      end
    end
  end

  // Other inputs
  logic ev_strobe_err = 1'b0;
  logic ev_fcmd_invalid = 1'b0;
  logic ev_off_wrap = 1'b0;
  logic ev_tag_mismatch = 1'b0;
  logic [11:0] link_locked = 12'hA5C;
  logic phase_locked = 1'b1;
  logic [7:0] orbit_count = 8'h3C;
  logic [3:0] upset_control = 4'd0;
  logic [FRAME_COUNTERS-1:0] frame_event = '0;

  // I2C bus: the controller drives SCL and pulls SDA, the target pulls SDA
  logic scl_drive = 1'b1;
  logic sda_pull = 1'b0;
  wire i2c_sda_oe;
  wire sda_pin = ~(sda_pull | i2c_sda_oe);

  wire [11:0] cfg_link_enable;
  wire [2:0] cfg_lock_n;
  wire [2:0] cfg_loss_n;
  wire [3:0] cfg_tag_offset;
  wire [527:0] cfg_gain;
  wire [575:0] cfg_threshold;
  wire [4:0] cfg_select_bc_n;
  wire [431:0] cfg_conv_weight;
  wire [31:0] cfg_conv_shift;
  wire cfg_conv_topology;
  wire [1023:0] cfg_dense_weight;
  wire [63:0] cfg_dense_scale;
  wire [63:0] cfg_dense_shift;
  wire [3:0] cfg_latent_width;
  wire cfg_dense_topology;
  wire [2:0] cfg_mode;
  wire [3:0] cfg_pack_latent_width;
  wire [4:0] cfg_pack_bc_n;
  wire [3:0] cfg_out_links;
  wire [7:0] cfg_train_count;
  wire [7:0] cfg_header;
  wire [31:0] cfg_idle_word;
  wire [31:0] cfg_train_word;
  wire [80:0] cfg_field_start;
  wire [8:0] cfg_field_enable;
  wire [8:0] cfg_payload_cap;
  wire upset;
  wire [3:0] upset_report;
  wire [2:0] cfg_buf_mode;
  wire [8:0] cfg_buf_payload_cap;
  wire [5:0] cfg_buf_auto_max_cells;
  wire buf_discard;

  // Pattern generator and snapshot buffer as the unit sees them: the generator keeps the bytes
  // that the window writes, and both answer a window read with the byte of its address in the
  // cycle after the request and hold it.
  logic gen_error_event = 1'b0;
  logic [4:0] snapshot_status = 5'h15;
  logic [3:0] snapshot_trigger_entry = 4'hA;
  logic [4:0] snapshot_valid = 5'h10;
  logic [3:0] snapshot_next = 4'h7;
  logic [11:0] snapshot_trigger_crossing = 12'hABC;
  logic [7:0] pattern_win_rdata = 8'hEE;
  logic [7:0] snapshot_win_rdata = 8'hEE;
  logic [7:0] gen_mem[1024];
  wire [11:0] cfg_pattern_source;
  wire [2:0] cfg_pattern_length;
  wire [4:0] cfg_pattern_slip;
  wire cfg_pattern_header;
  wire [3:0] cfg_pattern_tag_offset;
  wire pattern_copy;
  wire [11:0] pattern_restart;
  wire pattern_win_read;
  wire pattern_win_write;
  wire [9:0] pattern_win_addr;
  wire [7:0] pattern_win_wdata;
  wire cfg_snapshot_source;
  wire [6:0] cfg_snapshot_trigger;
  wire [3:0] cfg_snapshot_post;
  wire [11:0] cfg_snapshot_crossing;
  wire snapshot_arm;
  wire snapshot_trigger;
  wire snapshot_stop;
  wire snapshot_win_read;
  wire [10:0] snapshot_win_addr;

  function automatic logic [7:0] pattern_initial(input int offset);
    return 8'(offset * 37 + 11);
  endfunction

  function automatic logic [7:0] snapshot_byte(input int offset);
    return 8'(offset ^ (offset >> 3)) ^ 8'h5A;
  endfunction

  initial for (int i = 0; i < 1024; i++) gen_mem[i] = pattern_initial(i);

  always @(posedge clk) begin
    if (pattern_win_write) gen_mem[pattern_win_addr] <= pattern_win_wdata;
    if (pattern_win_read) pattern_win_rdata <= gen_mem[pattern_win_addr];
    if (snapshot_win_read) snapshot_win_rdata <= snapshot_byte(int'(snapshot_win_addr));
  end

  mt_cfg_rad #(
      .MAX_LINKS(MAX_LINKS),
      .BUF_DEPTH(BUF_DEPTH),
      .ACC_W    (ACC_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .i2c_scl               (scl_drive),
      .i2c_sda_in            (sda_pin),
      .i2c_addr              (I2C_LOW),
      .i2c_sda_oe            (i2c_sda_oe),
      .tok_valid             (tok_valid),
      .tok_commit            (tok_commit),
      .phase                 (phase),
      .cnum_next             (cnum_next),
      .tok_crossing_reset    (tok_crossing_reset),
      .commit_fire           (commit_fire),
      .ev_strobe_err         (ev_strobe_err),
      .ev_fcmd_invalid       (ev_fcmd_invalid),
      .ev_off_wrap           (ev_off_wrap),
      .ev_tag_mismatch       (ev_tag_mismatch),
      .frame_event           (frame_event),
      .link_locked           (link_locked),
      .phase_locked          (phase_locked),
      .orbit_count           (orbit_count),
      .upset_control         (upset_control),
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
      .upset                 (upset),
      .upset_report          (upset_report),
      .cfg_buf_mode          (cfg_buf_mode),
      .cfg_buf_payload_cap   (cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .buf_discard           (buf_discard),
      .cfg_pattern_source       (cfg_pattern_source),
      .cfg_pattern_length       (cfg_pattern_length),
      .cfg_pattern_slip         (cfg_pattern_slip),
      .cfg_pattern_header       (cfg_pattern_header),
      .cfg_pattern_tag_offset   (cfg_pattern_tag_offset),
      .pattern_copy             (pattern_copy),
      .pattern_restart          (pattern_restart),
      .pattern_win_read         (pattern_win_read),
      .pattern_win_write        (pattern_win_write),
      .pattern_win_addr         (pattern_win_addr),
      .pattern_win_wdata        (pattern_win_wdata),
      .pattern_win_rdata        (pattern_win_rdata),
      .gen_error_event          (gen_error_event),
      .cfg_snapshot_source      (cfg_snapshot_source),
      .cfg_snapshot_trigger     (cfg_snapshot_trigger),
      .cfg_snapshot_post        (cfg_snapshot_post),
      .cfg_snapshot_crossing    (cfg_snapshot_crossing),
      .snapshot_arm             (snapshot_arm),
      .snapshot_trigger         (snapshot_trigger),
      .snapshot_stop            (snapshot_stop),
      .snapshot_win_read        (snapshot_win_read),
      .snapshot_win_addr        (snapshot_win_addr),
      .snapshot_win_rdata       (snapshot_win_rdata),
      .snapshot_status          (snapshot_status),
      .snapshot_trigger_entry   (snapshot_trigger_entry),
      .snapshot_valid           (snapshot_valid),
      .snapshot_next            (snapshot_next),
      .snapshot_trigger_crossing(snapshot_trigger_crossing)
  );

  // Reference model of the register map, written from the register tables

  logic [7:0] ref_mem[0:65535];

  function automatic logic is_config(input logic [15:0] a);
    return a >= 16'h0100 && a < 16'h0600;
  endfunction

  // Implemented bits of a configuration byte
  function automatic logic [7:0] cfg_mask(input logic [15:0] a);
    if (a >= 16'h0120 && a <= 16'h012D) return a[0] ? 8'h81 : 8'hFF;
    if (a >= 16'h0200 && a <= 16'h025F) return a[0] ? 8'h07 : 8'hFF;
    if (a >= 16'h0300 && a <= 16'h035F) return a[0] ? 8'h0F : 8'hFF;
    if (a >= 16'h0400 && a <= 16'h0435) return 8'hFF;
    if (a >= 16'h0440 && a <= 16'h0447) return 8'h0F;
    if (a >= 16'h0500 && a <= 16'h057F) return 8'hFF;
    if (a >= 16'h0580 && a <= 16'h059F) return 8'h0F;
    if (a >= 16'h010C && a <= 16'h0113) return 8'hFF;
    case (a)
      16'h0100: return 8'h07;
      16'h0101: return 8'h0F;
      16'h0102: return 8'h1F;
      16'h0103: return 8'h0F;
      16'h0104: return 8'hFF;
      16'h0105: return 8'h0F;
      16'h0106: return 8'h07;
      16'h0107: return 8'h07;
      16'h0108: return 8'h0F;
      16'h0109: return 8'hFF;
      16'h010A: return 8'hFF;
      16'h012E: return 8'hFF;
      16'h012F: return 8'h01;
      16'h0130: return 8'h3F;
      16'h0132: return 8'hFF;
      16'h0133: return 8'h81;
      16'h0134: return 8'hFF;
      16'h0135: return 8'h81;
      16'h0138: return 8'hFF;
      16'h0139: return 8'h0F;
      16'h013A: return 8'h07;
      16'h013B: return 8'h1F;
      16'h013C: return 8'h01;
      default:  return 8'h00;
    endcase
  endfunction

  function automatic logic [7:0] cfg_reset(input logic [15:0] a);
    int   k;
    int   starts [7] = '{0, 8, 20, 23, 27, 0, 35};
    logic enables[7] = '{1, 1, 1, 1, 1, 0, 1};
    if (a >= 16'h0120 && a <= 16'h012D) begin
      k = (a - 16'h0120) / 2;
      return a[0] ? {enables[k], 6'd0, 1'(starts[k] >> 8)} : 8'(starts[k]);
    end
    if (a >= 16'h0200 && a <= 16'h025F) return a[0] ? 8'h04 : 8'h00;
    if (a >= 16'h0300 && a <= 16'h035F) return a[0] ? 8'h0F : 8'hFF;
    if (a >= 16'h0580 && a <= 16'h058F) return 8'h01;
    if (a >= 16'h0110 && a <= 16'h0113) return 8'hAA;
    case (a)
      16'h0101: return 8'd5;
      16'h0102: return 8'd16;
      16'h0103: return 8'd4;
      16'h0104: return 8'hFF;
      16'h0105: return 8'h0F;
      16'h0106: return 8'd3;
      16'h0107: return 8'd4;
      16'h0109: return 8'd4;
      16'h010A: return 8'hA5;
      16'h012E: return 8'd80;
      16'h013A: return 8'd4;
      16'h013C: return 8'd1;
      default:  return 8'h00;
    endcase
  endfunction

  // Windows and the snapshot settings
  function automatic logic in_pattern_window(input logic [15:0] a);
    return a >= A_PATTERN_WINDOW && a < A_PATTERN_WINDOW + 16'h0400;
  endfunction

  function automatic logic pattern_mapped(input logic [15:0] a);
    return in_pattern_window(a) && a[5:0] < 6'd48;
  endfunction

  function automatic logic in_snapshot_window(input logic [15:0] a);
    return a >= A_SNAPSHOT_WINDOW && a < A_SNAPSHOT_WINDOW + 16'h0800;
  endfunction

  function automatic logic [7:0] snapshot_setting_mask(input logic [15:0] a);
    case (a)
      16'h0048: return 8'h01;
      16'h0049: return 8'h7F;
      16'h004A: return 8'h0F;
      16'h004B: return 8'hFF;
      16'h004C: return 8'h0F;
      default:  return 8'h00;
    endcase
  endfunction

  // Field readers
  function automatic logic [2:0] m_mode();
    return ref_mem[16'h0100][2:0];
  endfunction
  function automatic logic [3:0] m_lw();
    return ref_mem[16'h0101][3:0];
  endfunction
  function automatic logic [4:0] m_bc_n();
    return ref_mem[16'h0102][4:0];
  endfunction
  function automatic logic [3:0] m_out_links();
    return ref_mem[16'h0103][3:0];
  endfunction
  // The CRC and report entries sit behind AUTO_MAX_CELLS, the other kinds at 0x0120 + 2k
  function automatic logic [15:0] field_address(input int k);
    if (k == CRC) return A_CRC_FIELD;
    if (k == REPORT) return A_REPORT_FIELD;
    return 16'h0120 + 16'(2 * k);
  endfunction
  function automatic logic [8:0] m_start(input int k);
    return {ref_mem[field_address(k)+1][0], ref_mem[field_address(k)]};
  endfunction
  function automatic logic m_enable(input int k);
    return ref_mem[field_address(k)+1][7];
  endfunction
  function automatic logic [8:0] m_cap();
    return {ref_mem[16'h012F][0], ref_mem[16'h012E]};
  endfunction
  function automatic logic [5:0] m_auto_max();
    return ref_mem[16'h0130][5:0];
  endfunction
  function automatic logic m_auto();
    return m_mode() == 3'd6 || m_mode() == 3'd7;
  endfunction
  function automatic logic [31:0] m_word(input logic [15:0] base);
    return {ref_mem[base+3], ref_mem[base+2], ref_mem[base+1], ref_mem[base]};
  endfunction
  function automatic logic [1:0] m_weight(input logic [15:0] base, input int w);
    return 2'(ref_mem[base+w/4] >> (2 * (w % 4)));
  endfunction

  // Packing table check from the bit map of the frame
  function automatic logic [5:0] model_check();
    logic [5:0] status = '0;
    logic covered[1024];
    int widths[FIELDS];
    int pw;
    for (int b = 0; b < 1024; b++) covered[b] = 1'b0;
    widths = '{8, 12, 3, 4, 8, 9, int'(m_cap()), 16, 4};
    status[0] = !mode_provided(m_mode());
    status[1] = m_lw() < 3 || m_lw() > 9 || m_bc_n() < 1 || m_bc_n() > 16 ||
        m_out_links() < 1 || m_out_links() > MAX_LINKS || ref_mem[16'h0106][2:0] == 0 ||
        ref_mem[16'h0107][2:0] < 2 || (m_auto() && m_auto_max() > 48) ||
        ref_mem[A_PATTERN_LENGTH][2:0] > 4;
    for (int k = 0; k < FIELDS; k++) begin
      if (m_enable(k)) begin
        for (int b = int'(m_start(k)); b < int'(m_start(k)) + widths[k]; b++) begin
          if (covered[b]) status[2] = 1'b1;
          covered[b] = 1'b1;
        end
        if (int'(m_start(k)) + widths[k] > 32 * int'(m_out_links())) status[3] = 1'b1;
      end
    end
    case (m_mode())
      3'd1: pw = m_cap();
      3'd2: pw = 13 * m_bc_n();
      3'd3: pw = 120;
      3'd4: pw = 336;
      default: pw = 16 * m_lw();
    endcase
    status[4] = !m_enable(6) || pw > int'(m_cap()) ||
        (m_mode() == 3'd1 && (!m_enable(5) || m_cap() < 69)) ||
        ((m_mode() == 3'd0 || m_mode() == 3'd5 || m_auto()) && !m_enable(2)) ||
        (m_auto() && (!m_enable(3) || 69 + 7 * int'(m_auto_max()) > int'(m_cap())));
    status[5] = m_enable(CRC) && m_start(CRC) % 16 != 0;
    return status;
  endfunction

  // Pattern group: source, length, slip, header and the group's own TAG_OFFSET
  function automatic logic [24:0] exp_pattern();
    return {
      ref_mem[16'h0139][3:0],
      ref_mem[16'h0138],
      ref_mem[16'h013A][2:0],
      ref_mem[16'h013B][4:0],
      ref_mem[16'h013C][0],
      ref_mem[16'h0108][3:0]
    };
  endfunction

  // Links that restart: a changed source, or a changed slip on a link that selects the generator
  function automatic logic [11:0] exp_restart(input logic [24:0] previous);
    logic [11:0] source = {ref_mem[16'h0139][3:0], ref_mem[16'h0138]};
    logic slip_changed = ref_mem[16'h013B][4:0] != previous[9:5];
    return (source ^ previous[24:13]) | (slip_changed ? source : 12'd0);
  endfunction

  // Expected contents of each active group, from the shadow model
  function automatic logic [17:0] exp_align();
    return {
      ref_mem[16'h0105][3:0], ref_mem[16'h0104], ref_mem[16'h0106][2:0], ref_mem[16'h0107][2:0]
    };
  endfunction
  function automatic logic [3:0] exp_tag();
    return ref_mem[16'h0108][3:0];
  endfunction
  function automatic logic [527:0] exp_calib();
    logic [527:0] v;
    for (int i = 0; i < 48; i++) v[11*i+:11] = {ref_mem[16'h0201+2*i][2:0], ref_mem[16'h0200+2*i]};
    return v;
  endfunction
  function automatic logic [580:0] exp_select();
    logic [575:0] v;
    for (int i = 0; i < 48; i++) v[12*i+:12] = {ref_mem[16'h0301+2*i][3:0], ref_mem[16'h0300+2*i]};
    return {v, m_bc_n()};
  endfunction
  // The conv and dense groups hold of MODE only whether it is 5 or 7, above their weights
  function automatic logic topology_b();
    return m_mode() == 3'd5 || m_mode() == 3'd7;
  endfunction
  function automatic logic [464:0] exp_conv();
    logic [431:0] w;
    logic [ 31:0] s;
    for (int i = 0; i < 216; i++) w[2*i+:2] = m_weight(16'h0400, i);
    for (int f = 0; f < 8; f++) s[4*f+:4] = ref_mem[16'h0440+f][3:0];
    return {topology_b(), w, s};
  endfunction
  function automatic logic [1156:0] exp_dense();
    logic [1023:0] w;
    logic [  63:0] scale;
    logic [  63:0] shift;
    for (int i = 0; i < 512; i++) w[2*i+:2] = m_weight(16'h0500, i);
    for (int j = 0; j < 16; j++) begin
      scale[4*j+:4] = ref_mem[16'h0580+j][3:0];
      shift[4*j+:4] = ref_mem[16'h0590+j][3:0];
    end
    return {topology_b(), w, scale, shift, m_lw()};
  endfunction
  function automatic logic [17:0] exp_buffer();
    return {m_mode(), m_cap(), m_auto_max()};
  endfunction

  // Packing table as the discard rule compares it: starts, enables and P
  function automatic logic [98:0] exp_table();
    logic [80:0] starts;
    logic [ 8:0] enables;
    for (int k = 0; k < FIELDS; k++) begin
      starts[9*k+:9] = m_start(k);
      enables[k] = m_enable(k);
    end
    return {starts, enables, m_cap()};
  endfunction

  function automatic logic [194:0] exp_pack();
    logic [80:0] starts;
    logic [ 8:0] enables;
    for (int k = 0; k < FIELDS; k++) begin
      starts[9*k+:9] = m_start(k);
      enables[k] = m_enable(k);
    end
    return {
      m_mode(),
      m_lw(),
      m_bc_n(),
      m_out_links(),
      ref_mem[16'h0109],
      ref_mem[16'h010A],
      m_word(16'h010C),
      m_word(16'h0110),
      starts,
      enables,
      m_cap()
    };
  endfunction

  // DUT views in the same layout
  wire [17:0] dut_align = {cfg_link_enable, cfg_lock_n, cfg_loss_n};
  wire [580:0] dut_select = {cfg_threshold, cfg_select_bc_n};
  wire [464:0] dut_conv = {cfg_conv_topology, cfg_conv_weight, cfg_conv_shift};
  wire [1156:0] dut_dense = {
    cfg_dense_topology, cfg_dense_weight, cfg_dense_scale, cfg_dense_shift, cfg_latent_width
  };
  wire [194:0] dut_pack = {
    cfg_mode,
    cfg_pack_latent_width,
    cfg_pack_bc_n,
    cfg_out_links,
    cfg_train_count,
    cfg_header,
    cfg_idle_word,
    cfg_train_word,
    cfg_field_start,
    cfg_field_enable,
    cfg_payload_cap
  };
  wire [194:0] dut_shadow_pack = {
    dut.shadow_mode,
    dut.shadow_latent_width,
    dut.shadow_bc_n,
    dut.shadow_out_links,
    dut.shadow_train_count,
    dut.shadow_header,
    dut.shadow_idle_word,
    dut.shadow_train_word,
    dut.shadow_field_start,
    dut.shadow_field_enable,
    dut.shadow_payload_cap
  };
  wire [17:0] dut_shadow_align = {dut.shadow_link_enable, dut.shadow_lock_n, dut.shadow_loss_n};

  // Commit machine, counters and write timing of the model
  logic [11:0] m_target;
  logic m_armed;
  logic [11:0] m_armed_target;
  logic m_done, m_cancelled, m_rej_target, m_rej_check;
  logic [L:1] m_line;
  logic m_window;
  logic m_fire;
  int m_counter[COUNTERS];
  logic [24:0] m_pattern;
  logic m_copy_due;
  logic [11:0] m_restart_due;
  logic m_refused;
  logic m_read_owned;
  logic m_win_write;
  logic [15:0] m_win_addr;
  logic [7:0] m_win_data;
  logic [2:0] m_snapshot_pulse;
  logic m_memory_loaded = 1'b0;
  int n_pattern_copies = 0;
  int n_window_reads = 0;
  int n_window_writes = 0;
  int n_refused = 0;
  int n_snapshot_pulses = 0;
  int m_frames[FRAME_COUNTERS];
  logic [7:0] m_kept[FRAME_COUNTERS];

  logic [17:0] m_align;
  logic [3:0] m_tag;
  logic [527:0] m_calib;
  logic [580:0] m_select;
  logic [464:0] m_conv;
  logic [1156:0] m_dense;
  logic [194:0] m_pack;
  logic [17:0] m_buffer;
  logic [98:0] m_table;
  logic m_discard;

  // Report bits due per cycle
  logic [REGIONS-1:0] report_due[int];
  int n_report_bits = 0;

  // Writes presented by the target, in order
  int pend_cycle[$];
  logic [15:0] pend_addr[$];
  logic [7:0] pend_data[$];

  int capture_cycle = -1;
  logic [15:0] capture_addr;
  logic [7:0] capture_expect;
  logic [15:0] m_ptr = 16'h0000;

  int n_fire = 0;
  int n_discard = 0;
  int n_reject_check = 0;
  int n_held = 0;
  int n_window_held = 0;
  int n_applied = 0;
  int n_reads = 0;
  int n_errors = 0;
  int last_scl_fall = 0;
  int fire_cycle = -1;

  function automatic void model_reset();
    // The pattern memory is not reset, so the model keeps what it last wrote there
    for (int a = 0; a < 65536; a++) begin
      if (in_pattern_window(16'(a))) begin
        if (!m_memory_loaded) ref_mem[a] = pattern_initial(a - int'(A_PATTERN_WINDOW));
      end else begin
        ref_mem[a] = is_config(16'(a)) ? cfg_reset(16'(a)) : 8'h00;
      end
    end
    m_memory_loaded = 1'b1;
    m_pattern = exp_pattern();
    m_copy_due = 1'b0;
    m_restart_due = '0;
    m_refused = 1'b0;
    m_read_owned = 1'b0;
    m_target = '0;
    m_armed = 1'b0;
    m_armed_target = '0;
    {m_done, m_cancelled, m_rej_target, m_rej_check} = '0;
    m_line = '0;
    for (int i = 0; i < COUNTERS; i++) m_counter[i] = 0;
    for (int i = 0; i < FRAME_COUNTERS; i++) begin
      m_frames[i] = 0;
      m_kept[i]   = 8'h00;
    end
    m_align = exp_align();
    m_tag = exp_tag();
    m_calib = exp_calib();
    m_select = exp_select();
    m_conv = exp_conv();
    m_dense = exp_dense();
    m_pack = exp_pack();
    m_buffer = exp_buffer();
    m_table = exp_table();
    m_ptr = 16'h0000;
    pend_cycle.delete();
    pend_addr.delete();
    pend_data.delete();
    report_due.delete();
  endfunction

  function automatic logic m_owned();
    return m_pattern[24:13] != 12'd0;
  endfunction

  function automatic logic [7:0] model_read(input logic [15:0] a);
    if (is_config(a)) return ref_mem[a];
    if (in_pattern_window(a)) return pattern_mapped(a) && !m_read_owned ? ref_mem[a] : 8'h00;
    if (in_snapshot_window(a)) return snapshot_byte(int'(a - A_SNAPSHOT_WINDOW));
    if (snapshot_setting_mask(a) != 8'h00) return ref_mem[a];
    case (a)
      16'h0000: return 8'h4D;
      16'h0001: return `MT_REVISION_VALUE;
      16'h0002: return 8'(MAX_LINKS);
      16'h0003: return 8'(BUF_DEPTH);
      16'h0004: return 8'(ACC_W);
      16'h0011: return m_target[7:0];
      16'h0012: return {4'd0, m_target[11:8]};
      16'h0013: return {2'd0, m_window, m_rej_check, m_rej_target, m_cancelled, m_done, m_armed};
      16'h0014: return {2'd0, model_check()};
      16'h0019, 16'h001A, 16'h001B, 16'h001C, 16'h001D, 16'h001E, 16'h001F:
      return 8'(m_counter[a-16'h0019]);
      16'h0020: return link_locked[7:0];
      16'h0021: return {4'd0, link_locked[11:8]};
      16'h0022: return orbit_count;
      16'h0023: return {7'd0, phase_locked};
      16'h0024: return {6'd0, m_refused, m_owned()};
      16'h0041: return {3'd0, snapshot_status};
      16'h0042: return {4'd0, snapshot_trigger_entry};
      16'h0043: return {3'd0, snapshot_valid};
      16'h0044: return {4'd0, snapshot_next};
      16'h0045: return snapshot_trigger_crossing[7:0];
      16'h0046: return {4'd0, snapshot_trigger_crossing[11:8]};
      16'h0028, 16'h002A, 16'h002C, 16'h002E, 16'h0030: return 8'(m_frames[(a-A_FRAMES)/2]);
      16'h0029, 16'h002B, 16'h002D, 16'h002F, 16'h0031: return m_kept[(a-A_FRAMES)/2];
      default: return 8'h00;
    endcase
  endfunction

  // A frame counter's low byte taken for a read keeps the high byte of the same count
  function automatic void model_take(input logic [15:0] a);
    if (a >= A_FRAMES && a < A_FRAMES + 16'(2 * FRAME_COUNTERS) && !a[0])
      m_kept[(a-A_FRAMES)/2] = 8'(m_frames[(a-A_FRAMES)/2] >> 8);
  endfunction

  function automatic logic [16*FRAME_COUNTERS-1:0] m_frame_counts();
    logic [16*FRAME_COUNTERS-1:0] counts;
    for (int i = 0; i < FRAME_COUNTERS; i++) counts[16*i+:16] = 16'(m_frames[i]);
    return counts;
  endfunction

  function automatic logic [8*FRAME_COUNTERS-1:0] m_kept_bytes();
    logic [8*FRAME_COUNTERS-1:0] kept;
    for (int i = 0; i < FRAME_COUNTERS; i++) kept[8*i+:8] = m_kept[i];
    return kept;
  endfunction

  function automatic void count_event(input int i);
    if (m_counter[i] < 255) m_counter[i]++;
  endfunction

  function automatic void model_apply(input logic [15:0] a, input logic [7:0] d);
    logic target_ok;
    n_applied++;
    if (is_config(a)) begin
      ref_mem[a] = d & cfg_mask(a);
    end else if (snapshot_setting_mask(a) != 8'h00) begin
      ref_mem[a] = d & snapshot_setting_mask(a);
    end else if (a == A_SNAPSHOT_CTRL) begin
      m_snapshot_pulse = d[2:0];
    end else if (pattern_mapped(a)) begin
      if (m_owned()) begin
        m_refused = 1'b1;
        n_refused++;
      end else begin
        ref_mem[a] = d;
        m_win_write = 1'b1;
        m_win_addr = a;
        m_win_data = d;
      end
    end else if (a == 16'h0011) begin
      m_target[7:0] = d;
    end else if (a == 16'h0012) begin
      m_target[11:8] = d[3:0];
    end else if (a == A_COMMIT_CTRL) begin
      if (d[1]) begin
        if (m_armed) m_cancelled = 1'b1;
        m_armed = 1'b0;
      end else if (d[0]) begin
        target_ok = m_target < CROSSINGS;
        {m_done, m_cancelled, m_rej_check} = '0;
        m_rej_target = !target_ok;
        m_armed = target_ok;
        m_armed_target = m_target;
      end
    end else if (a == A_COUNTER_CLEAR) begin
      for (int i = 0; i < COUNTERS; i++) if (d[i]) m_counter[i] = 0;
      if (d[7]) m_refused = 1'b0;
    end else if (a == A_FRAME_CLEAR) begin
      for (int i = 0; i < FRAME_COUNTERS; i++) if (d[i]) m_frames[i] = 0;
    end
  endfunction

  task automatic fail(input string msg);
    n_errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // A mismatch in cycle t is due on upset_report in cycle t + 2
  function automatic void note_upset(input int region, input int mismatch_cycle);
    logic [REGIONS-1:0] due;
    due = report_due.exists(mismatch_cycle + 2) ? report_due[mismatch_cycle+2] : '0;
    report_due[mismatch_cycle+2] = due | REGIONS'(1 << region);
  endfunction

  logic in_reset = 1'b0;

  // One model step per cycle, at the edge that ends it
  always @(posedge clk) begin
    logic hit;
    logic check_ok;
    logic [11:0] number;
    logic allowed;
    int events[COUNTERS];
    if (!rst_n) begin
      if (!in_reset) model_reset();
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;

      // Commit decision of this cycle
      number = tok_crossing_reset ? 12'd0 : cnum_next;
      check_ok = 1'b1;
      hit = tok_start && m_armed && number == m_armed_target;
      if (hit) check_ok = model_check() == 6'd0;
      m_fire   = hit && check_ok;
      m_window = m_fire || (|m_line[WINDOW_LAST:1]);
      if (commit_fire !== m_fire)
        fail($sformatf("commit_fire %b, expected %b", commit_fire, m_fire));
      if (m_fire) begin
        n_fire++;
        fire_cycle = cycle;
      end

      // Outputs of this cycle
      if (dut_align !== m_align) fail("align group");
      if (cfg_tag_offset !== m_tag) fail("tag group");
      if (cfg_gain !== m_calib) fail("calib group");
      if (dut_select !== m_select) fail("select group");
      if (dut_conv !== m_conv) fail("conv group");
      if (dut_dense !== m_dense) fail("dense group");
      if (dut_pack !== m_pack) fail("pack group");
      if ({cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells} !== m_buffer)
        fail("buffer group");
      if ({cfg_pattern_source, cfg_pattern_length, cfg_pattern_slip, cfg_pattern_header,
           cfg_pattern_tag_offset} !== m_pattern)
        fail("pattern group");
      if (pattern_copy !== m_copy_due || pattern_restart !== m_restart_due)
        fail($sformatf("pattern_copy %b restart %03h, expected %b %03h", pattern_copy,
                       pattern_restart, m_copy_due, m_restart_due));
      if (m_copy_due) n_pattern_copies++;
      if ({cfg_snapshot_crossing, cfg_snapshot_post, cfg_snapshot_trigger, cfg_snapshot_source} !==
          {ref_mem[16'h004C][3:0], ref_mem[16'h004B], ref_mem[16'h004A][3:0], ref_mem[16'h0049][6:0],
           ref_mem[16'h0048][0]})
        fail("snapshot settings");

      // Window row requests, one cycle ahead of the take (c + 5)
      if ((dut.read_ahead === 1'b1) !== (cycle == capture_cycle - 1))
        fail("read-ahead pulse not exactly one cycle before the take");
      if (cycle == capture_cycle - 1) begin
        m_read_owned = m_owned();
        if (pattern_mapped(capture_addr) && m_owned()) begin
          m_refused = 1'b1;
          n_refused++;
        end
      end
      if (pattern_win_read !== (cycle == capture_cycle - 1 && pattern_mapped(capture_addr) &&
                                !m_owned()))
        fail($sformatf("pattern_win_read %b for %04h", pattern_win_read, capture_addr));
      if (pattern_win_read === 1'b1) begin
        n_window_reads++;
        if (pattern_win_addr !== capture_addr[9:0]) fail("pattern_win_addr of a read");
      end
      if (snapshot_win_read !== (cycle == capture_cycle - 1 && in_snapshot_window(capture_addr)))
        fail($sformatf("snapshot_win_read %b for %04h", snapshot_win_read, capture_addr));
      if (snapshot_win_read === 1'b1) begin
        n_window_reads++;
        if (snapshot_win_addr !== capture_addr[10:0]) fail("snapshot_win_addr");
      end

      // Queue discard, judged against the copies before this cycle's loads
      m_discard = m_line[POS_BUFFER-1] && m_buffer[17:15] == 3'd1 &&
          (m_mode() != 3'd1 || exp_table() != m_table);
      if (buf_discard !== m_discard)
        fail($sformatf("buf_discard %b, expected %b", buf_discard, m_discard));
      if (m_discard) n_discard++;
      if (dut_shadow_pack !== exp_pack()) fail("settings shadow");
      if (dut_shadow_align !== exp_align()) fail("link shadow");
      if (dut.shadow_tag_offset !== exp_tag()) fail("tag shadow");
      if (dut.shadow_auto_max_cells !== m_auto_max()) fail("AUTO_MAX_CELLS shadow");
      if (dut.frame_count !== m_frame_counts()) fail("frame counters");
      if (dut.u_regs.capture_q !== m_kept_bytes()) fail("frame counter high bytes kept");

      // Byte taken for a read
      if (cycle == capture_cycle) begin
        capture_expect = model_read(capture_addr);
        model_take(capture_addr);
        if (dut.u_i2c.read_take_reg !== 1'b1) fail("read byte not taken at c + 6");
      end else if (dut.u_i2c.read_take_reg === 1'b1) begin
        fail("read byte taken at an unexpected cycle");
      end

      // Byte presented by the target
      if (dut.u_i2c.write_valid_reg === 1'b1) begin
        if (pend_cycle.size() == 0 || pend_cycle[pend_cycle.size()-1] != cycle) begin
          fail("write presented at an unexpected cycle");
        end else if (dut.u_i2c.reg_addr !== pend_addr[pend_cycle.size()-1] ||
                     dut.u_i2c.write_data !== pend_data[pend_cycle.size()-1]) begin
          fail("write presented with wrong address or data");
        end
      end else if (pend_cycle.size() != 0 && pend_cycle[pend_cycle.size()-1] == cycle) begin
        fail("write not presented at c + 6");
      end

      // Copies loaded at the end of this cycle
      m_copy_due = m_fire;
      m_restart_due = m_fire ? exp_restart(m_pattern) : '0;
      if (m_fire) m_pattern = exp_pattern();
      if (m_line[POS_ALIGN-1]) m_align = exp_align();
      if (m_line[POS_TAG-1]) m_tag = exp_tag();
      if (m_line[POS_CALIB-1]) m_calib = exp_calib();
      if (m_line[POS_SELECT-1]) m_select = exp_select();
      if (m_line[POS_CONV-1]) m_conv = exp_conv();
      if (m_line[POS_DENSE-1]) m_dense = exp_dense();
      if (m_line[POS_BUFFER-1]) m_buffer = exp_buffer();
      if (m_line[POS_PACK-1]) begin
        m_pack  = exp_pack();
        m_table = exp_table();
        m_done  = 1'b1;
      end

      if (hit) begin
        m_armed = 1'b0;
        if (!check_ok) begin
          m_rej_check = 1'b1;
          n_reject_check++;
        end
      end

      // Upset report of this cycle, then the control sources of this cycle
      if (upset_report !== (report_due.exists(cycle) ? report_due[cycle] : '0))
        fail($sformatf("upset_report %04b, expected %04b", upset_report,
                       report_due.exists(cycle) ? report_due[cycle] : '0));
      if (upset_report !== '0) n_report_bits++;
      report_due.delete(cycle);
      if (upset_control[0] || upset_control[1]) note_upset(`MT_REPORT_TIME, cycle);
      if (upset_control[2]) note_upset(`MT_REPORT_ALIGN, cycle);
      if (upset_control[3]) note_upset(`MT_REPORT_CONTROL, cycle);

      // Events, then the write of this cycle
      events = '{
          ev_strobe_err,
          ev_fcmd_invalid,
          ev_off_wrap,
          ev_tag_mismatch,
          0,
          |upset_control,
          gen_error_event
      };
      for (int i = 0; i < COUNTERS; i++) if (events[i] != 0) count_event(i);
      for (int i = 0; i < FRAME_COUNTERS; i++)
        if (frame_event[i] && m_frames[i] < FRAME_COUNT_MAX) m_frames[i]++;

      allowed = phase >= 3 && phase <= 9 && !m_window;
      m_win_write = 1'b0;
      m_snapshot_pulse = '0;
      if (pend_cycle.size() != 0 && pend_cycle[0] <= cycle) begin
        if (allowed) begin
          if (pend_cycle[0] < cycle) n_held++;
          model_apply(pend_addr[0], pend_data[0]);
          void'(pend_cycle.pop_front());
          void'(pend_addr.pop_front());
          void'(pend_data.pop_front());
        end else if (pend_cycle[0] == cycle && m_window) begin
          n_window_held++;
        end
      end

      if (pattern_win_write !== m_win_write)
        fail($sformatf("pattern_win_write %b, expected %b", pattern_win_write, m_win_write));
      if (m_win_write) begin
        n_window_writes++;
        if (pattern_win_addr !== m_win_addr[9:0] || pattern_win_wdata !== m_win_data)
          fail("pattern window write address or data");
      end
      if ({snapshot_stop, snapshot_trigger, snapshot_arm} !== m_snapshot_pulse)
        fail($sformatf("snapshot control pulses %b%b%b, expected %03b", snapshot_stop,
                       snapshot_trigger, snapshot_arm, m_snapshot_pulse));
      if (m_snapshot_pulse != '0) n_snapshot_pulses++;

      m_line = {m_line[L-1:1], m_fire};
    end
    cycle = cycle + 1;
  end

  // SDA is moved by the target only within 8 cycles after SCL falls, and never in reset
  logic sda_oe_last = 1'b0;
  logic scl_last = 1'b1;
  always @(negedge clk) begin
    if (scl_last && !scl_drive) last_scl_fall = cycle;
    if (!rst_n && i2c_sda_oe) fail("SDA driven in reset");
    if (rst_n && i2c_sda_oe !== sda_oe_last) begin
      if (scl_drive) fail("SDA moved while SCL high");
      if (cycle - last_scl_fall > 8) fail("SDA moved more than 8 cycles after SCL fell");
    end
    sda_oe_last = i2c_sda_oe;
    scl_last = scl_drive;
  end

  // I2C controller at the minimum timing

  int   last_rise;
  int   last_ack_fall;
  logic glitch = 1'b0;
  event ack_fall_event;

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(input int c);
    while (cycle < c) @(negedge clk);
  endtask

  // High phase of SCL; with glitch set, a 2-cycle dip on SCL and a 2-cycle pulse on SDA
  task automatic scl_high();
    scl_drive = 1'b1;
    if (glitch) begin
      wait_cycles(4);
      scl_drive = 1'b0;
      wait_cycles(2);
      scl_drive = 1'b1;
      wait_cycles(3);
      sda_pull = ~sda_pull;
      wait_cycles(2);
      sda_pull = ~sda_pull;
      wait_cycles(5);
    end else begin
      wait_cycles(16);
    end
    scl_drive = 1'b0;
  endtask

  task automatic i2c_start();
    if (!scl_drive) begin
      wait_cycles(4);
      sda_pull = 1'b0;
      wait_cycles(12);
      scl_drive = 1'b1;
      wait_cycles(8);
    end
    sda_pull = 1'b1;
    wait_cycles(8);
    scl_drive = 1'b0;
  endtask

  task automatic i2c_stop();
    wait_cycles(4);
    sda_pull = 1'b1;
    wait_cycles(12);
    scl_drive = 1'b1;
    wait_cycles(8);
    sda_pull = 1'b0;
    wait_cycles(16);
  endtask

  // A held SCL high phase places the fall that ends the next acknowledge sent, when set
  int ack_fall_at = 0;
  // The same for the acknowledge before the first byte of the next register read
  int read_ack_fall_at = 0;

  // Sends a byte; for a written data byte the model is told of the write at c + 6
  task automatic send_byte(input logic [7:0] data, input logic is_data, input int rise_at,
                           output logic acked);
    for (int i = 7; i >= 0; i--) begin
      wait_cycles(4);
      sda_pull = ~data[i];
      wait_cycles(12);
      if (i == 0 && rise_at > 0) begin
        if (cycle > rise_at) fail("requested SCL rise already passed");
        wait_until(rise_at);
      end
      if (i == 0) begin
        last_rise = cycle;
        if (is_data) begin
          pend_cycle.push_back(cycle + 6);
          pend_addr.push_back(m_ptr);
          pend_data.push_back(data);
          m_ptr = m_ptr + 16'd1;
        end
      end
      scl_high();
    end
    wait_cycles(4);
    sda_pull = 1'b0;
    wait_cycles(12);
    scl_drive = 1'b1;
    wait_cycles(8);
    acked = !sda_pin;
    wait_cycles(8);
    if (ack_fall_at > 0) begin
      if (cycle > ack_fall_at) fail("requested acknowledge fall already passed");
      wait_until(ack_fall_at);
      ack_fall_at = 0;
    end
    scl_drive = 1'b0;
    last_ack_fall = cycle;
    ->ack_fall_event;
  endtask

  // Sends a few bits of a byte and stops there
  task automatic send_bits(input logic [7:0] data, input int count);
    for (int i = 7; i > 7 - count; i--) begin
      wait_cycles(4);
      sda_pull = ~data[i];
      wait_cycles(12);
      scl_high();
    end
  endtask

  task automatic recv_byte(input logic last, output logic [7:0] data);
    capture_addr = m_ptr;
    capture_cycle = last_ack_fall + 6;
    m_ptr = m_ptr + 16'd1;
    for (int i = 7; i >= 0; i--) begin
      if (i == 7) begin
        wait_cycles(4);
        sda_pull = 1'b0;
        wait_cycles(12);
      end else begin
        wait_cycles(16);
      end
      scl_drive = 1'b1;
      wait_cycles(8);
      data[i] = sda_pin;
      wait_cycles(8);
      scl_drive = 1'b0;
    end
    wait_cycles(4);
    sda_pull = ~last;
    wait_cycles(12);
    scl_drive = 1'b1;
    wait_cycles(16);
    scl_drive = 1'b0;
    last_ack_fall = cycle;
    ->ack_fall_event;
    n_reads++;
    if (data !== capture_expect) begin
      fail($sformatf("read %04h gave %02h, expected %02h", capture_addr, data, capture_expect));
    end
  endtask

  logic [7:0] wbuf[256];
  logic [7:0] rbuf[256];
  int data_rise_at = 0;

  task automatic send_address(input logic [15:0] addr);
    logic acked;
    send_byte({DEVICE, 1'b0}, 1'b0, 0, acked);
    if (!acked) fail("device address not acknowledged");
    send_byte(addr[15:8], 1'b0, 0, acked);
    if (!acked) fail("address high byte not acknowledged");
    send_byte(addr[7:0], 1'b0, 0, acked);
    if (!acked) fail("address low byte not acknowledged");
    m_ptr = addr;
  endtask

  // Write wbuf[0..n-1] from addr; data_rise_at places the last SCL rise of the first byte
  task automatic reg_write(input logic [15:0] addr, input int n);
    logic acked;
    i2c_start();
    send_address(addr);
    for (int i = 0; i < n; i++) begin
      send_byte(wbuf[i], 1'b1, i == 0 ? data_rise_at : 0, acked);
      if (!acked) fail($sformatf("data byte %0d not acknowledged", i));
    end
    data_rise_at = 0;
    i2c_stop();
  endtask

  task automatic reg_write1(input logic [15:0] addr, input logic [7:0] data);
    wbuf[0] = data;
    reg_write(addr, 1);
  endtask

  // Read n bytes from addr into rbuf, each checked against the model at its capture cycle
  task automatic reg_read(input logic [15:0] addr, input int n);
    logic acked;
    i2c_start();
    send_address(addr);
    i2c_start();
    ack_fall_at = read_ack_fall_at;
    read_ack_fall_at = 0;
    send_byte({DEVICE, 1'b1}, 1'b0, 0, acked);
    if (!acked) fail("device address for the read not acknowledged");
    for (int i = 0; i < n; i++) recv_byte(i == n - 1, rbuf[i]);
    i2c_stop();
  endtask

  task automatic current_read(input int n);
    logic acked;
    i2c_start();
    send_byte({DEVICE, 1'b1}, 1'b0, 0, acked);
    if (!acked) fail("device address not acknowledged");
    for (int i = 0; i < n; i++) recv_byte(i == n - 1, rbuf[i]);
    i2c_stop();
  endtask

  task automatic expect_byte(input int i, input logic [7:0] value, input string what);
    if (rbuf[i] !== value) fail($sformatf("%s: read %02h, expected %02h", what, rbuf[i], value));
  endtask

  // Whole shadow against the model
  task automatic check_shadow();
    logic [ 464:0] conv;
    logic [1156:0] dense;
    conv  = exp_conv();
    dense = exp_dense();
    if ({dut.shadow_gain} !== exp_calib()) fail("gain shadow");
    if ({dut.shadow_threshold, dut.shadow_bc_n} !== exp_select()) fail("threshold shadow");
    if ({dut.shadow_conv_weight, dut.shadow_conv_shift} !== conv[463:0]) fail("conv shadow");
    if ({dut.shadow_dense_weight, dut.shadow_dense_scale, dut.shadow_dense_shift,
         dut.shadow_latent_width} !== dense[1155:0]) begin
      fail("dense shadow");
    end
  endtask

  // Time helpers

  // Phase of a future cycle, with tokens at every phase 0
  function automatic int phase_at(input int c);
    return (int'(phase) + c - cycle) % SLOT;
  endfunction

  // Cycle and number of the first token whose crossing number is n, after cycle c
  function automatic int token_cycle_of(input int n, input int c);
    int t = cycle + (SLOT - int'(phase)) % SLOT;
    int num = cnum_next;
    while (t <= c || num != n) begin
      t += SLOT;
      num = (num + 1) % CROSSINGS;
    end
    return t;
  endfunction

  function automatic int number_at(input int c);
    int t = cycle + (SLOT - int'(phase)) % SLOT;
    int num = cnum_next;
    while (t < c) begin
      t += SLOT;
      num = (num + 1) % CROSSINGS;
    end
    return num;
  endfunction

  task automatic wait_commit_quiet();
    wait_cycles(2 * L);
    while (m_armed || m_window || (|m_line)) wait_cycles(SLOT);
  endtask

  task automatic write_target(input int target);
    wbuf[0] = 8'(target);
    wbuf[1] = 8'(target >> 8);
    reg_write(A_TARGET_LO, 2);
  endtask

  task automatic read_status(output logic [7:0] status);
    reg_read(A_COMMIT_STATUS, 1);
    status = rbuf[0];
  endtask

  // Directed cases

  task automatic test_reset_no_ack();
    logic acked;
    rst_n = 1'b0;
    i2c_start();
    send_byte({DEVICE, 1'b0}, 1'b0, 0, acked);
    if (acked) fail("target acknowledged in reset");
    i2c_stop();
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(30);
  endtask

  task automatic test_ids_and_unmapped();
    reg_read(16'h0000, 5);
    expect_byte(0, 8'h4D, "ID");
    expect_byte(1, `MT_REVISION_VALUE, "REVISION");
    expect_byte(2, 8'(MAX_LINKS), "MAX_LINKS");
    expect_byte(3, 8'(BUF_DEPTH), "BUF_DEPTH");
    expect_byte(4, 8'(ACC_W), "ACC_W");

    // Continues at 0x0005
    current_read(2);
    expect_byte(0, 8'h00, "unmapped 0x0005");

    reg_read(16'hFFFF, 2);
    expect_byte(0, 8'h00, "unmapped 0xFFFF");
    expect_byte(1, 8'h4D, "ID after the wrap");

    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(16'h010B, 1);
    expect_byte(0, 8'h00, "unmapped 0x010B");
    reg_read(16'h0436, 1);
    expect_byte(0, 8'h00, "unmapped 0x0436");
    reg_read(16'h1834, 1);
    expect_byte(0, 8'h00, "unmapped 0x1834");

    reg_read(16'h0020, 4);
    expect_byte(0, link_locked[7:0], "LINK_LOCKED_LO");
    expect_byte(1, {4'd0, link_locked[11:8]}, "LINK_LOCKED_HI");
    expect_byte(2, orbit_count, "ORBIT_COUNT");
    expect_byte(3, {7'd0, phase_locked}, "TIME_STATUS");

    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "CHECK_STATUS after reset");
    reg_read(A_HEADER, 1);
    expect_byte(0, 8'hA5, "HEADER after reset");
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(A_PAYLOAD_CAP, 4);
    expect_byte(0, 8'd80, "PAYLOAD_CAP after reset");
    expect_byte(2, 8'h00, "AUTO_MAX_CELLS after reset");
    expect_byte(3, 8'h00, "unmapped 0x0131");
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(A_CRC_FIELD, 5);
    expect_byte(0, 8'h00, "CRC field start after reset");
    expect_byte(1, 8'h00, "CRC field disabled after reset");
    expect_byte(2, 8'h00, "report field start after reset");
    expect_byte(3, 8'h00, "report field disabled after reset");
    expect_byte(4, 8'h00, "unmapped 0x0136");

    // PATTERN_STATUS, the frame counters and their kept high bytes start at zero, and 0x0025 and
    // 0x0026 are unmapped
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(16'h0024, 14);
    for (int i = 0; i < 14; i++) expect_byte(i, 8'h00, "frame counter page after reset");
  endtask

  task automatic test_read_only_ignored();
    wbuf[0] = 8'h12;
    wbuf[1] = 8'h34;
    wbuf[2] = 8'h56;
    reg_write(16'h0000, 3);
    reg_write1(A_STROBE_ERR, 8'h77);
    reg_write1(A_COMMIT_STATUS, 8'hFF);
    reg_write1(16'h2000, 8'h99);
    reg_read(16'h0000, 3);
    expect_byte(0, 8'h4D, "ID after a write");
    expect_byte(1, `MT_REVISION_VALUE, "REVISION after a write");
    reg_read(A_COMMIT_STATUS, 1);
    expect_byte(0, 8'h00, "COMMIT_STATUS after a write");
    reg_read(16'h2000, 1);
    expect_byte(0, 8'h00, "unmapped after a write");

    // The frame counters and their kept bytes ignore writes
    frame_event = 5'b10101;
    @(negedge clk);
    frame_event = '0;
    for (int i = 0; i < 2 * FRAME_COUNTERS; i++) wbuf[i] = 8'hC3;
    reg_write(A_FRAMES, 2 * FRAME_COUNTERS);
    reg_read(A_FRAMES, 2 * FRAME_COUNTERS);
    for (int i = 0; i < FRAME_COUNTERS; i++) begin
      expect_byte(2 * i, 8'(i % 2 == 0), "frame counter low byte after a write");
      expect_byte(2 * i + 1, 8'h00, "frame counter high byte after a write");
    end
    reg_write1(A_FRAME_CLEAR, 8'h1F);
  endtask

  task automatic test_register_kinds();
    // Gains 3 and 4, with bits above the field
    wbuf[0] = 8'h34;
    wbuf[1] = 8'hFE;
    wbuf[2] = 8'h78;
    wbuf[3] = 8'h05;
    reg_write(16'h0206, 4);
    reg_read(16'h0206, 4);
    expect_byte(1, 8'h06, "GAIN[3] high byte");
    expect_byte(3, 8'h05, "GAIN[4] high byte");

    // Thresholds
    wbuf[0] = 8'h00;
    wbuf[1] = 8'hF1;
    reg_write(16'h035E, 2);
    reg_read(16'h035D, 4);
    expect_byte(2, 8'h01, "THRESHOLD[47] high byte");
    expect_byte(3, 8'h00, "past the thresholds");

    // Weights, packed four to a byte
    wbuf[0] = 8'b11_10_01_00;
    wbuf[1] = 8'h5A;
    reg_write(16'h0400, 2);
    wbuf[0] = 8'hC3;
    reg_write(16'h0434, 2);
    wbuf[0] = 8'h1E;
    wbuf[1] = 8'hF7;
    reg_write(16'h0500, 2);
    reg_write1(16'h057F, 8'h81);
    reg_read(16'h0433, 4);
    reg_read(16'h057E, 3);

    // Shifts and scales
    wbuf[0] = 8'hFF;
    wbuf[1] = 8'h09;
    reg_write(16'h0446, 2);
    wbuf[0] = 8'h37;
    reg_write(16'h058F, 2);
    reg_read(16'h0445, 4);
    expect_byte(1, 8'h0F, "CONV_SHIFT[6]");
    reg_read(16'h058E, 3);

    // 4-byte words, table and settings
    wbuf[0] = 8'hEF;
    wbuf[1] = 8'hBE;
    wbuf[2] = 8'hAD;
    wbuf[3] = 8'hDE;
    reg_write(16'h010C, 4);
    reg_read(16'h010B, 6);
    expect_byte(1, 8'hEF, "IDLE_WORD byte 0");
    expect_byte(4, 8'hDE, "IDLE_WORD byte 3");
    reg_read(16'h0120, 20);
    expect_byte(3, 8'h80, "FIELD[1] high byte");
    expect_byte(11, 8'h00, "FIELD[5] high byte");
    expect_byte(13, 8'h80, "FIELD[6] high byte");
    expect_byte(14, 8'd80, "PAYLOAD_CAP low byte");
    reg_read(16'h0100, 11);
    check_shadow();

    // The CRC entry keeps start bits 7:0, start bit 8 in bit 0 and the enable in bit 7
    wbuf[0] = 8'hFF;
    wbuf[1] = 8'hFF;
    reg_write(A_CRC_FIELD, 2);
    reg_read(16'h0131, 4);
    expect_byte(0, 8'h00, "unmapped 0x0131 after a CRC write");
    expect_byte(1, 8'hFF, "CRC field low byte after 0xFF");
    expect_byte(2, 8'h81, "CRC field high byte after 0xFF");
    expect_byte(3, 8'h00, "report field low byte after a CRC write");
    if (dut.shadow_field_start[9*CRC+:9] !== 9'h1FF || dut.shadow_field_enable[CRC] !== 1'b1)
      fail("CRC shadow after 0xFF");
    if (dut.shadow_field_start[9*`MT_FIELD_PAYLOAD+:9] !== 9'd35 ||
        dut.shadow_payload_cap !== 9'd80)
      fail("CRC write reached PAYLOAD_CAP or the payload entry");
    wbuf[0] = 8'h30;
    wbuf[1] = 8'h00;
    reg_write(A_CRC_FIELD, 2);
    if (dut.shadow_field_start[9*CRC+:9] !== 9'd48 || dut.shadow_field_enable[CRC] !== 1'b0)
      fail("CRC shadow after 0x0030");
    wbuf[0] = 8'h00;
    reg_write(A_CRC_FIELD, 2);

    // The report entry has the same layout, and the byte after it is unmapped
    wbuf[0] = 8'hFF;
    wbuf[1] = 8'hFF;
    wbuf[2] = 8'hFF;
    reg_write(A_REPORT_FIELD, 3);
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(16'h0133, 4);
    expect_byte(0, 8'h00, "CRC field high byte after a report write");
    expect_byte(1, 8'hFF, "report field low byte after 0xFF");
    expect_byte(2, 8'h81, "report field high byte after 0xFF");
    expect_byte(3, 8'h00, "unmapped 0x0136 after a report write");
    if (dut.shadow_field_start[9*REPORT+:9] !== 9'h1FF || dut.shadow_field_enable[REPORT] !== 1'b1)
      fail("report shadow after 0xFF");
    if (dut.shadow_field_start[9*CRC+:9] !== 9'd0 || dut.shadow_field_enable[CRC] !== 1'b0)
      fail("report write reached the CRC entry");
    wbuf[0] = 8'h2B;
    wbuf[1] = 8'h01;
    reg_write(A_REPORT_FIELD, 2);
    reg_read(A_REPORT_FIELD, 2);
    expect_byte(0, 8'h2B, "report field low byte after 0x012B");
    expect_byte(1, 8'h01, "report field high byte after 0x012B");
    if (dut.shadow_field_start[9*REPORT+:9] !== 9'h12B || dut.shadow_field_enable[REPORT] !== 1'b0)
      fail("report shadow after 0x012B");
    wbuf[0] = 8'h00;
    wbuf[1] = 8'h00;
    reg_write(A_REPORT_FIELD, 2);

    // AUTO_MAX_CELLS keeps bits 5:0, and the byte after it is unmapped
    wbuf[0] = 8'hFF;
    wbuf[1] = 8'hFF;
    reg_write(A_AUTO_MAX_CELLS, 2);
    reg_read(16'h012F, 3);
    expect_byte(1, 8'h3F, "AUTO_MAX_CELLS after 0xFF");
    expect_byte(2, 8'h00, "unmapped 0x0131 after a write");
    if (dut.shadow_auto_max_cells !== 6'h3F) fail("AUTO_MAX_CELLS shadow after 0xFF");
    reg_write1(A_AUTO_MAX_CELLS, 8'hAA);
    reg_read(A_AUTO_MAX_CELLS, 1);
    expect_byte(0, 8'h2A, "AUTO_MAX_CELLS after 0xAA");
    reg_write1(A_AUTO_MAX_CELLS, 8'd0);
    reg_read(A_AUTO_MAX_CELLS, 1);
    expect_byte(0, 8'h00, "AUTO_MAX_CELLS after 0");
  endtask

  // One setting changed from the reset table, CHECK_STATUS read, setting restored
  task automatic check_case(input logic [15:0] addr, input logic [7:0] value,
                            input logic [7:0] expected, input string what);
    logic [7:0] saved;
    saved = ref_mem[addr];
    reg_write1(addr, value);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, expected, what);
    reg_write1(addr, saved);
  endtask

  // Reset table: header 0, tag 8, mode 20, flags 23, sum 27, payload 35 with P = 80,
  // four links (128 bits), latent width 5 (W = 80)
  task automatic test_check_table();
    check_case(16'h0100, 8'd1, 8'h10 | mode_bit(1), "threshold mode without a pointer");
    check_case(16'h0100, 8'd2, 8'h10 | mode_bit(2), "best-choice mode, W = 208");
    check_case(16'h0100, 8'd3, 8'h10 | mode_bit(3), "super cell mode, W = 120");
    check_case(16'h0100, 8'd4, 8'h10 | mode_bit(4), "repeater mode, W = 336");
    check_case(16'h0100, 8'd5, mode_bit(5), "encoder B mode, W = 80");
    check_case(16'h0100, 8'd6, mode_bit(6), "automatic mode, W = 80, AUTO_MAX_CELLS 0");
    check_case(16'h0100, 8'd7, mode_bit(7), "automatic B mode, W = 80, AUTO_MAX_CELLS 0");
    check_case(16'h0125, 8'h00, 8'h10 | mode_bit(0), "encoder mode without a mode field");

    // Encoder B has the payload rule of mode 0 and needs the mode field too
    reg_write1(16'h0100, 8'd5);
    check_case(16'h012D, 8'h00, 8'h10 | mode_bit(5), "encoder B without a payload field");
    check_case(16'h0125, 8'h00, 8'h10 | mode_bit(5), "encoder B without a mode field");
    check_case(16'h0101, 8'd15, 8'h12 | mode_bit(5), "encoder B with latent width 15");
    check_case(16'h0101, 8'd9, 8'h10 | mode_bit(5), "encoder B with latent width 9, W = 144");
    check_case(16'h012E, 8'd79, 8'h10 | mode_bit(5), "encoder B with P one below W");

    // The automatic modes need the payload, mode and flags fields, W = 16 LW and the longest
    // record they may choose, 69 + 7 AUTO_MAX_CELLS, within P, and AUTO_MAX_CELLS at most 48.
    // The record pointer is not needed.
    reg_write1(16'h0100, 8'd6);
    check_case(16'h012D, 8'h00, 8'h10 | mode_bit(6), "automatic mode without a payload field");
    check_case(16'h0125, 8'h00, 8'h10 | mode_bit(6), "automatic mode without a mode field");
    check_case(16'h0127, 8'h00, 8'h10 | mode_bit(6), "automatic mode without a flags field");
    check_case(16'h0101, 8'd15, 8'h12 | mode_bit(6), "automatic mode with latent width 15");
    check_case(16'h0101, 8'd6, 8'h10 | mode_bit(6), "automatic mode with W = 96 over P");
    check_case(A_AUTO_MAX_CELLS, 8'd1, mode_bit(6), "automatic mode, a record of 76 bits");
    check_case(A_AUTO_MAX_CELLS, 8'd2, 8'h10 | mode_bit(6), "automatic mode, a record of 83 bits");
    check_case(A_AUTO_MAX_CELLS, 8'd48, 8'h10 | mode_bit(6), "automatic mode, 48 cells");
    check_case(A_AUTO_MAX_CELLS, 8'd49, 8'h12 | mode_bit(6), "automatic mode, 49 cells");
    check_case(A_AUTO_MAX_CELLS, 8'hFF, 8'h12 | mode_bit(6), "automatic mode, 63 cells");
    reg_write1(16'h0100, 8'd7);
    check_case(16'h0125, 8'h00, 8'h10 | mode_bit(7), "automatic B mode without a mode field");
    check_case(16'h0127, 8'h00, 8'h10 | mode_bit(7), "automatic B mode without a flags field");
    check_case(16'h012B, 8'h80, 8'h04 | mode_bit(7), "automatic B mode, pointer on the header");
    check_case(A_AUTO_MAX_CELLS, 8'd49, 8'h12 | mode_bit(7), "automatic B mode, 49 cells");
    check_case(A_AUTO_MAX_CELLS, 8'd1, mode_bit(7), "automatic B mode, a record of 76 bits");
    reg_write1(16'h0101, 8'd3);
    check_case(A_PAYLOAD_CAP, 8'd69, mode_bit(7), "automatic B mode, LW 3 and P = 69");
    check_case(A_PAYLOAD_CAP, 8'd68, 8'h10 | mode_bit(7), "automatic B mode, LW 3 and P = 68");
    reg_write1(16'h0101, 8'd5);

    // Outside the automatic modes AUTO_MAX_CELLS is not checked
    reg_write1(A_AUTO_MAX_CELLS, 8'd63);
    reg_write1(16'h0100, 8'd0);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "encoder mode with AUTO_MAX_CELLS 63");
    check_case(16'h0100, 8'd5, mode_bit(5), "encoder B mode with AUTO_MAX_CELLS 63");
    reg_write1(A_AUTO_MAX_CELLS, 8'd0);
    check_case(16'h0101, 8'd2, 8'h02, "latent width 2");
    check_case(16'h0101, 8'd3, 8'h00, "latent width 3");
    check_case(16'h0101, 8'd9, 8'h10, "latent width 9, W = 144");
    check_case(16'h0101, 8'd10, 8'h12, "latent width 10");
    check_case(16'h0102, 8'd0, 8'h02, "BC_N 0");
    check_case(16'h0102, 8'd1, 8'h00, "BC_N 1");
    check_case(16'h0102, 8'd17, 8'h02, "BC_N 17");
    check_case(16'h0103, 8'd0, 8'h0A, "no output link");
    check_case(16'h0103, 8'd3, 8'h08, "payload past three links");
    check_case(16'h0103, 8'(MAX_LINKS), 8'h00, "OUT_LINKS at MAX_LINKS");
    check_case(16'h0103, 8'(MAX_LINKS + 1), 8'h02, "OUT_LINKS above MAX_LINKS");
    check_case(16'h0106, 8'd0, 8'h02, "LOCK_N 0");
    check_case(16'h0106, 8'd1, 8'h00, "LOCK_N 1");
    check_case(16'h0107, 8'd1, 8'h02, "LOSS_N 1");
    check_case(16'h0107, 8'd2, 8'h00, "LOSS_N 2");
    check_case(16'h0122, 8'd7, 8'h04, "tag on the header");
    check_case(16'h0122, 8'd9, 8'h04, "tag on the mode");
    check_case(16'h012B, 8'h80, 8'h04, "record pointer enabled on the header");
    check_case(16'h0129, 8'h81, 8'h08, "module sum at 283");
    check_case(16'h012C, 8'd48, 8'h00, "payload ending on the last link bit");
    check_case(16'h012C, 8'd49, 8'h08, "payload one bit past the links");
    check_case(16'h012D, 8'h00, 8'h10, "payload disabled");
    check_case(16'h012E, 8'd79, 8'h10, "P one below W");

    // Threshold-sum mode with a record pointer at 115
    wbuf[0] = 8'd115;
    wbuf[1] = 8'h80;
    reg_write(16'h012A, 2);
    check_case(16'h0100, 8'd1, mode_bit(1), "threshold mode with a pointer");
    reg_write1(16'h0100, 8'd1);
    check_case(16'h012E, 8'd68, 8'h10 | mode_bit(1), "threshold mode with P = 68");
    reg_write1(16'h0100, 8'd0);

    // Every pair of fields on five links with the CRC at 128 and the report at 144: one moved
    // onto the start of the other, where the CRC also breaks its alignment off a multiple of 16
    reg_write1(16'h0103, 8'd5);
    crc_case(128, 1'b1, 8'h00, "five links with the CRC at 128");
    crc_enable(128);
    report_case(144, 1'b1, 8'h00, "five links with the CRC at 128 and the report at 144");
    report_enable(144);
    begin
      int starts[FIELDS] = '{0, 8, 20, 23, 27, 115, 35, 128, 144};
      int widths[FIELDS] = '{8, 12, 3, 4, 8, 9, 80, 16, 4};
      for (int i = 0; i < FIELDS; i++) begin
        for (int j = 0; j < FIELDS; j++) begin
          if (j != i) begin
            check_case(field_address(j), 8'(starts[i]),
                       8'h04 | ((starts[i] + widths[j] > 160) ? 8'h08 : 8'h00) |
                           ((j == CRC && starts[i] % 16 != 0) ? 8'h20 : 8'h00), $sformatf(
                       "field %0d on field %0d", j, i));
          end
        end
      end
    end
    crc_enable(-1);
    report_enable(-1);
    reg_write1(16'h0103, 8'd4);

    wbuf[0] = 8'd0;
    wbuf[1] = 8'h00;
    reg_write(16'h012A, 2);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "reset table restored");
  endtask

  // CRC entry: start, or disabled for a negative start
  task automatic crc_enable(input int start);
    wbuf[0] = start < 0 ? 8'h00 : 8'(start);
    wbuf[1] = start < 0 ? 8'h00 : {1'b1, 6'd0, 1'(start >> 8)};
    reg_write(A_CRC_FIELD, 2);
  endtask

  // One CRC entry against the table as it stands, CHECK_STATUS read, entry disabled again
  task automatic crc_case(input int start, input logic enable, input logic [7:0] expected,
                          input string what);
    wbuf[0] = 8'(start);
    wbuf[1] = {enable, 6'd0, 1'(start >> 8)};
    reg_write(A_CRC_FIELD, 2);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, expected, what);
    crc_enable(-1);
  endtask

  // The CRC field is 16 bits wide, takes part in the overlap and link rules like any field, and
  // must start on a multiple of 16; disabled, it is not checked, and no mode needs it
  task automatic test_crc_rules();
    crc_case(0, 1'b1, 8'h04, "CRC on the header");
    crc_case(8, 1'b1, 8'h24, "CRC at 8 on the tag");
    crc_case(112, 1'b1, 8'h04, "CRC at 112 on the end of the payload");
    crc_case(115, 1'b1, 8'h28, "CRC at 115 past four links");
    crc_case(120, 1'b1, 8'h28, "CRC at 120 past four links");
    crc_case(128, 1'b1, 8'h08, "CRC at 128 past four links");
    crc_case(256, 1'b1, 8'h08, "CRC at 256, start bit 8");
    crc_case(5, 1'b0, 8'h00, "disabled CRC at 5");
    crc_case(511, 1'b0, 8'h00, "disabled CRC at 511");
    crc_case(112, 1'b0, 8'h00, "disabled CRC on the payload");
    reg_write1(16'h0103, 8'd5);
    crc_case(128, 1'b1, 8'h00, "CRC at 128 on five links");
    crc_case(144, 1'b1, 8'h00, "CRC in the last half word of five links");
    crc_case(136, 1'b1, 8'h20, "CRC at 136 on five links");
    crc_case(145, 1'b1, 8'h28, "CRC at 145 past five links");
    crc_case(160, 1'b1, 8'h08, "CRC at 160 past five links");
    reg_write1(16'h0103, 8'(MAX_LINKS));
    crc_case(176, 1'b1, 8'h00, "CRC in the high half of the last link");
    crc_case(184, 1'b1, 8'h28, "CRC at 184 past the last link");
    crc_case(400, 1'b1, 8'h08, "CRC at 400 past the last link");
    reg_write1(16'h0103, 8'd4);

    // No mode needs the CRC, and the automatic modes take it like any other field
    reg_write1(16'h0100, 8'd6);
    reg_write1(16'h0103, 8'd5);
    crc_case(128, 1'b1, mode_bit(6), "automatic mode with the CRC at 128");
    crc_case(130, 1'b1, 8'h20 | mode_bit(6), "automatic mode with the CRC at 130");
    reg_write1(16'h0103, 8'd4);
    reg_write1(16'h0100, 8'd0);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "reset table after the CRC rules");
  endtask

  // Report entry: start, or disabled for a negative start
  task automatic report_enable(input int start);
    wbuf[0] = start < 0 ? 8'h00 : 8'(start);
    wbuf[1] = start < 0 ? 8'h00 : {1'b1, 6'd0, 1'(start >> 8)};
    reg_write(A_REPORT_FIELD, 2);
  endtask

  // One report entry against the table as it stands, CHECK_STATUS read, entry disabled again
  task automatic report_case(input int start, input logic enable, input logic [7:0] expected,
                             input string what);
    wbuf[0] = 8'(start);
    wbuf[1] = {enable, 6'd0, 1'(start >> 8)};
    reg_write(A_REPORT_FIELD, 2);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, expected, what);
    report_enable(-1);
  endtask

  // The report field is 4 bits wide and takes part in the overlap and link rules from any start
  // bit. Disabled, it is not checked, and no mode needs it.
  task automatic test_report_rules();
    report_case(0, 1'b1, 8'h04, "report on the header");
    report_case(5, 1'b1, 8'h04, "report over the header and the tag");
    report_case(33, 1'b1, 8'h04, "report over the sum and the payload");
    report_case(111, 1'b1, 8'h04, "report on the end of the payload");
    report_case(115, 1'b1, 8'h00, "report at 115, right after the payload");
    report_case(121, 1'b1, 8'h00, "report at 121");
    report_case(124, 1'b1, 8'h00, "report ending on the last link bit");
    report_case(125, 1'b1, 8'h08, "report one bit past four links");
    report_case(128, 1'b1, 8'h08, "report at 128 past four links");
    report_case(300, 1'b1, 8'h08, "report at 300, start bit 8");
    report_case(0, 1'b0, 8'h00, "disabled report on the header");
    report_case(125, 1'b0, 8'h00, "disabled report past the links");
    report_case(511, 1'b0, 8'h00, "disabled report at 511");

    // Overlapping a field and past the links at once: a record pointer at 119 ends on bit 127
    wbuf[0] = 8'd119;
    wbuf[1] = 8'h80;
    reg_write(16'h012A, 2);
    report_case(116, 1'b1, 8'h04, "report at 116 on the pointer");
    report_case(126, 1'b1, 8'h0C, "report at 126 on the pointer and past four links");
    report_case(128, 1'b1, 8'h08, "report at 128 past four links, after the pointer");
    wbuf[0] = 8'd0;
    wbuf[1] = 8'h00;
    reg_write(16'h012A, 2);

    // Against the CRC on five links, whose alignment rule the report does not share
    reg_write1(16'h0103, 8'd5);
    crc_enable(128);
    report_case(140, 1'b1, 8'h04, "report at 140 on the CRC");
    report_case(125, 1'b1, 8'h04, "report at 125 over the CRC's first bit");
    report_case(124, 1'b1, 8'h00, "report at 124 just before the CRC");
    report_case(144, 1'b1, 8'h00, "report right after the CRC");
    report_case(156, 1'b1, 8'h00, "report ending on the last bit of five links");
    report_case(157, 1'b1, 8'h08, "report one bit past five links");
    crc_enable(-1);
    reg_write1(16'h0103, 8'(MAX_LINKS));
    report_case(188, 1'b1, 8'h00, "report on the last bits of the last link");
    report_case(189, 1'b1, 8'h08, "report one bit past the last link");
    report_case(259, 1'b1, 8'h08, "report at 259 past the last link");
    reg_write1(16'h0103, 8'd4);

    // No mode needs the report, and the automatic modes take it like any other field
    reg_write1(16'h0100, 8'd6);
    report_case(115, 1'b1, mode_bit(6), "automatic mode with the report at 115");
    report_case(114, 1'b1, 8'h04 | mode_bit(6), "automatic mode with the report on the payload");
    reg_write1(16'h0100, 8'd0);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "reset table after the report rules");
  endtask

  // Payload rule of each mode at its edge, with the mode bit taken from the mask
  task automatic test_payload_rules();
    // Best-choice, W = 13 N
    reg_write1(16'h0100, 8'd2);
    check_case(16'h0102, 8'd6, mode_bit(2), "best-choice N = 6, W = 78");
    check_case(16'h0102, 8'd7, 8'h10 | mode_bit(2), "best-choice N = 7, W = 91");
    reg_write1(16'h0102, 8'd6);
    check_case(16'h0125, 8'h00, mode_bit(2), "best-choice without a mode field");
    check_case(16'h012E, 8'd78, mode_bit(2), "best-choice P = W = 78");
    check_case(16'h012E, 8'd77, 8'h10 | mode_bit(2), "best-choice P = 77");
    reg_write1(16'h0102, 8'd16);

    // Super cell, W = 120, with five links for a payload at 35
    reg_write1(16'h0100, 8'd3);
    reg_write1(16'h0103, 8'd5);
    check_case(16'h012E, 8'd120, mode_bit(3), "super cell P = 120");
    check_case(16'h012E, 8'd119, 8'h10 | mode_bit(3), "super cell P = 119");

    // Repeater, W = 336; no table of this build holds it, so the outside bit is set too
    reg_write1(16'h0100, 8'd4);
    wbuf[0] = 8'h50;
    wbuf[1] = 8'h01;
    reg_write(16'h012E, 2);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h08 | mode_bit(4), "repeater P = 336");
    reg_write1(16'h012E, 8'h4F);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h18 | mode_bit(4), "repeater P = 335");
    wbuf[0] = 8'd80;
    wbuf[1] = 8'd0;
    reg_write(16'h012E, 2);
    reg_write1(16'h0103, 8'd4);

    // Threshold-sum, W = P, record pointer enabled and P at least 69
    reg_write1(16'h0100, 8'd1);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h10 | mode_bit(1), "threshold-sum without a pointer");
    wbuf[0] = 8'd115;
    wbuf[1] = 8'h80;
    reg_write(16'h012A, 2);
    check_case(16'h012E, 8'd69, mode_bit(1), "threshold-sum P = 69");
    check_case(16'h012E, 8'd68, 8'h10 | mode_bit(1), "threshold-sum P = 68");
    check_case(16'h012D, 8'h00, 8'h10 | mode_bit(1), "threshold-sum without a payload field");

    wbuf[0] = 8'd0;
    wbuf[1] = 8'h00;
    reg_write(16'h012A, 2);
    reg_write1(16'h0100, 8'd0);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "reset table after the payload rules");
  endtask

  // The longest record of the automatic modes at the edge of P on all six links: mode field at
  // 0, flags at 3 and the payload at 7, the other fields off
  task automatic test_auto_rules();
    for (int k = 0; k < 7; k++) begin
      wbuf[2*k]   = 8'd0;
      wbuf[2*k+1] = 8'h00;
    end
    wbuf[2*`MT_FIELD_MODE+1] = 8'h80;
    wbuf[2*`MT_FIELD_FLAGS] = 8'd3;
    wbuf[2*`MT_FIELD_FLAGS+1] = 8'h80;
    wbuf[2*`MT_FIELD_PAYLOAD] = 8'd7;
    wbuf[2*`MT_FIELD_PAYLOAD+1] = 8'h80;
    wbuf[14] = 8'd181;
    wbuf[15] = 8'd0;
    wbuf[16] = 8'd16;
    reg_write(A_FIELD_BASE, 17);
    reg_write1(16'h0103, 8'(MAX_LINKS));
    reg_write1(16'h0100, 8'd7);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, mode_bit(7), "automatic B mode, 16 cells, P = 181");
    check_case(A_AUTO_MAX_CELLS, 8'd17, 8'h10 | mode_bit(7), "automatic B mode, 17 cells, P = 181");
    check_case(A_PAYLOAD_CAP, 8'd180, 8'h10 | mode_bit(7), "automatic B mode, 16 cells, P = 180");
    check_case(A_PAYLOAD_CAP, 8'd185, mode_bit(7), "automatic B mode, P = 185 to the last bit");
    check_case(A_PAYLOAD_CAP, 8'd186, 8'h08 | mode_bit(7),
               "automatic B mode, P = 186 past the links");
    check_case(16'h0100, 8'd6, mode_bit(6), "automatic mode, 16 cells, P = 181");
    reg_write1(16'h0100, 8'd0);
    check_case(16'h0127, 8'h00, 8'h00, "encoder mode without a flags field");
    check_case(16'h0100, 8'd1, 8'h10 | mode_bit(1), "threshold-sum without a pointer");
    restore_table();
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "reset table after the automatic rules");
  endtask

  task automatic test_wrong_address();
    logic acked;
    logic [15:0] ptr = m_ptr;
    i2c_start();
    send_byte({DEVICE ^ 7'h02, 1'b0}, 1'b0, 0, acked);
    if (acked) fail("a different device address was acknowledged");
    send_byte(8'h01, 1'b0, 0, acked);
    if (acked) fail("byte after a foreign address acknowledged");
    send_byte(8'h0A, 1'b0, 0, acked);
    send_byte(8'h3C, 1'b0, 0, acked);
    i2c_stop();
    m_ptr = ptr;
    reg_read(A_HEADER, 1);
    expect_byte(0, 8'hA5, "HEADER after a foreign write");
  endtask

  // A byte cut by STOP or by a repeated START is dropped
  task automatic test_abandoned_bytes();
    i2c_start();
    send_address(A_HEADER);
    send_bits(8'h3C, 5);
    i2c_stop();
    i2c_start();
    send_address(A_HEADER);
    send_bits(8'h3C, 3);
    i2c_start();
    i2c_stop();
    reg_read(A_HEADER, 1);
    expect_byte(0, 8'hA5, "HEADER after abandoned bytes");
  endtask

  // Pulses shorter than three cycles pass unseen; a 3-cycle pulse is taken
  task automatic test_glitch_filter();
    glitch = 1'b1;
    reg_write1(16'h0109, 8'h6D);
    glitch = 1'b0;
    reg_read(16'h0109, 1);
    expect_byte(0, 8'h6D, "TRAIN_COUNT written through glitches");

    wait_cycles(10);
    sda_pull = 1'b1;
    wait_cycles(2);
    sda_pull = 1'b0;
    wait_cycles(12);
    if (dut.u_i2c.state_reg !== 3'd0) fail("2-cycle SDA pulse taken as START");
    begin
      logic seen_start = 1'b0;
      sda_pull = 1'b1;
      wait_cycles(3);
      sda_pull = 1'b0;
      for (int i = 0; i < 12; i++) begin
        @(negedge clk);
        if (dut.u_i2c.state_reg === 3'd1) seen_start = 1'b1;
      end
      if (!seen_start) fail("3-cycle SDA pulse not taken as START");
      if (dut.u_i2c.state_reg !== 3'd0) fail("end of the 3-cycle pulse not taken as STOP");
    end
  endtask

  // A write lands in cycle c + 6 when the phase allows it, otherwise at the next phase 3
  task automatic test_write_timing();
    int x;
    int held;
    held = n_held;
    x = cycle + 2000;
    while (phase_at(x + 6) != 3) x++;
    data_rise_at = x;
    wbuf[0] = 8'h5E;
    reg_write(A_HEADER, 1);
    if (n_held != held) fail("write at phase 3 was held");
    if (dut.shadow_header !== 8'h5E) fail("write at phase 3 not applied");

    x = cycle + 2000;
    while (phase_at(x + 6) != 10) x++;
    data_rise_at = x;
    wbuf[0] = 8'h6F;
    reg_write(A_HEADER, 1);
    if (n_held != held + 1) fail("write at phase 10 was not held");

    x = cycle + 2000;
    while (phase_at(x + 6) != 9) x++;
    data_rise_at = x;
    wbuf[0] = 8'h70;
    reg_write(A_HEADER, 1);
    if (n_held != held + 1) fail("write at phase 9 was held");
  endtask

  // Capture at c + 6: an event in c + 5 is read, one in c + 6 is not
  task automatic test_read_timing();
    int count_before;
    count_before = m_counter[0];
    fork
      reg_read(A_STROBE_ERR, 1);
      begin
        // Three address bytes, then the device address for the read
        repeat (4) @(ack_fall_event);
        wait_until(last_ack_fall + 5);
        ev_strobe_err = 1'b1;
        wait_cycles(2);
        ev_strobe_err = 1'b0;
      end
    join
    expect_byte(0, 8'(count_before + 1), "STROBE_ERR_COUNT at c + 6");
    reg_read(A_STROBE_ERR, 1);
    expect_byte(0, 8'(count_before + 2), "STROBE_ERR_COUNT later");
  endtask

  task automatic pulse(input int which, input int n);
    for (int i = 0; i < n; i++) begin
      case (which)
        0: ev_strobe_err = 1'b1;
        1: ev_fcmd_invalid = 1'b1;
        2: ev_off_wrap = 1'b1;
        default: ev_tag_mismatch = 1'b1;
      endcase
      @(negedge clk);
      {ev_strobe_err, ev_fcmd_invalid, ev_off_wrap, ev_tag_mismatch} = 4'd0;
      @(negedge clk);
    end
  endtask

  task automatic test_counters();
    int x;
    pulse(0, 3);
    pulse(1, 5);
    pulse(2, 300);
    pulse(3, 7);
    reg_read(A_STROBE_ERR, 4);
    expect_byte(1, 8'd5, "FCMD_INVALID_COUNT");
    expect_byte(2, 8'd255, "OFF_WRAP_COUNT saturated");
    expect_byte(3, 8'd7, "TAG_MISMATCH_COUNT");

    // Clear two counters; an event in the clear cycle is lost
    x = cycle + 2000;
    while (phase_at(x + 6) != 5) x++;
    data_rise_at = x;
    fork
      reg_write1(A_COUNTER_CLEAR, 8'h05);
      begin
        wait_until(x + 6);
        ev_strobe_err   = 1'b1;
        ev_fcmd_invalid = 1'b1;
        @(negedge clk);
        ev_strobe_err   = 1'b0;
        ev_fcmd_invalid = 1'b0;
      end
    join
    reg_read(A_STROBE_ERR, 4);
    expect_byte(0, 8'd0, "STROBE_ERR_COUNT after the clear");
    expect_byte(1, 8'd6, "FCMD_INVALID_COUNT kept");
    expect_byte(2, 8'd0, "OFF_WRAP_COUNT after the clear");
    reg_write1(A_COUNTER_CLEAR, 8'h3F);
    reg_read(A_STROBE_ERR, 6);
    for (int i = 0; i < 6; i++) expect_byte(i, 8'd0, "counter after clearing all");
  endtask

  // Frame counters

  task automatic frame_pulses(input logic [FRAME_COUNTERS-1:0] which, input int n);
    for (int i = 0; i < n; i++) begin
      frame_event = which;
      @(negedge clk);
      frame_event = '0;
      @(negedge clk);
    end
  endtask

  // All ten bytes, each low byte followed by its high byte
  task automatic read_frames();
    reg_read(A_FRAMES, 2 * FRAME_COUNTERS);
  endtask

  task automatic expect_frames(input int expected[FRAME_COUNTERS], input string what);
    read_frames();
    for (int i = 0; i < FRAME_COUNTERS; i++) begin
      if ({rbuf[2*i+1], rbuf[2*i]} !== 16'(expected[i]))
        fail($sformatf("%s: frame counter %0d read %04h, expected %04h", what, i,
                       {rbuf[2*i+1], rbuf[2*i]}, expected[i]));
    end
  endtask

  // A clear written so that it lands at phase 5 of cycle x + 6, with frame events in that cycle
  task automatic frame_clear_with_events(input logic [7:0] clear, input logic [4:0] events);
    int x;
    x = cycle + 2000;
    while (phase_at(x + 6) != 5) x++;
    data_rise_at = x;
    fork
      reg_write1(A_FRAME_CLEAR, clear);
      begin
        wait_until(x + 6);
        frame_event = events;
        @(negedge clk);
        frame_event = '0;
      end
    join
  endtask

  task automatic test_frame_counters();
    int expected[FRAME_COUNTERS];
    frame_pulses(5'b00001, 3);
    frame_pulses(5'b00010, 260);
    frame_pulses(5'b00100, 7);
    frame_pulses(5'b01000, 1);
    frame_pulses(5'b10000, 2);
    frame_pulses(5'b10101, 4);
    expect_frames('{7, 260, 11, 1, 6}, "frame counters after their events");

    // Low then high byte while the count passes 0x01FF: the event in the cycle before the low
    // byte is taken is read, the one in that cycle is left for the next read
    frame_pulses(5'b00010, 250);
    fork
      reg_read(A_FRAMES + 16'd2, 2);
      begin
        repeat (4) @(ack_fall_event);
        wait_until(last_ack_fall + 5);
        frame_event = 5'b00010;
        wait_cycles(2);
        frame_event = '0;
      end
    join
    expect_byte(0, 8'hFF, "ZERO_SUM_FRAMES_LO at 0x01FF");
    expect_byte(1, 8'h01, "ZERO_SUM_FRAMES_HI kept with 0x01FF");
    if (dut.frame_count[16+:16] !== 16'h0200) fail("zero-sum frame counter not at 0x0200");
    reg_read(A_FRAMES + 16'd2, 2);
    expect_byte(0, 8'h00, "ZERO_SUM_FRAMES_LO at 0x0200");
    expect_byte(1, 8'h02, "ZERO_SUM_FRAMES_HI at 0x0200");

    // A high byte read alone gives the byte kept at the last low byte read, and a clear leaves
    // that byte alone
    frame_pulses(5'b00010, 256);
    reg_read(A_FRAMES + 16'd3, 1);
    expect_byte(0, 8'h02, "ZERO_SUM_FRAMES_HI alone after 256 more events");
    reg_write1(A_FRAME_CLEAR, 8'h02);
    reg_read(A_FRAMES + 16'd3, 1);
    expect_byte(0, 8'h02, "ZERO_SUM_FRAMES_HI alone after a clear");
    expect_frames('{7, 0, 11, 1, 6}, "frame counters after the zero-sum clear");

    // A clear wins over an event in its own cycle, and the other counters count it
    frame_clear_with_events(8'h05, 5'b00111);
    expect_frames('{0, 1, 0, 1, 6}, "clear in the cycle of an event");

    // Unused bits clear nothing, and each register clears only its own counters
    reg_write1(A_FRAME_CLEAR, 8'hE0);
    expect_frames('{0, 1, 0, 1, 6}, "clear of the unused bits");
    pulse(0, 2);
    reg_write1(A_COUNTER_CLEAR, 8'h3F);
    expect_frames('{0, 1, 0, 1, 6}, "COUNTER_CLEAR of every event counter");
    pulse(0, 2);
    reg_write1(A_FRAME_CLEAR, 8'h1F);
    reg_read(A_STROBE_ERR, 1);
    expect_byte(0, 8'd2, "STROBE_ERR_COUNT after FRAME_COUNTER_CLEAR");
    expect_frames('{0, 0, 0, 0, 0}, "FRAME_COUNTER_CLEAR of every frame counter");

    // Saturation at 65,535 with an event every cycle
    frame_event = '1;
    wait_cycles(FRAME_COUNT_MAX - 1);
    frame_event = '0;
    @(negedge clk);
    if (dut.frame_count !== {FRAME_COUNTERS{16'hFFFE}}) fail("frame counters not at 65,534");
    frame_pulses('1, 1);
    if (dut.frame_count !== {FRAME_COUNTERS{16'hFFFF}}) fail("frame counters not at 65,535");
    frame_event = '1;
    wait_cycles(40);
    frame_event = '0;
    expect_frames('{FRAME_COUNT_MAX, FRAME_COUNT_MAX, FRAME_COUNT_MAX, FRAME_COUNT_MAX,
                    FRAME_COUNT_MAX}, "frame counters saturated");

    // Each clear bit alone, with every other counter away from zero
    expected = '{FRAME_COUNTERS{FRAME_COUNT_MAX}};
    for (int i = 0; i < FRAME_COUNTERS; i++) begin
      frame_pulses('1, i + 1);
      for (int j = 0; j < FRAME_COUNTERS; j++)
        expected[j] = expected[j] + i + 1 > FRAME_COUNT_MAX ? FRAME_COUNT_MAX : expected[j] + i + 1;
      reg_write1(A_FRAME_CLEAR, 8'(1 << i));
      expected[i] = 0;
      expect_frames(expected, $sformatf("FRAME_COUNTER_CLEAR bit %0d alone", i));
    end
    reg_write1(A_FRAME_CLEAR, 8'h1F);
  endtask

  // Flips of one copy are corrected and counted once a cycle
  task automatic test_upsets();
    logic [10:0] gain_before;
    gain_before = cfg_gain[11*2+:11];

    @(negedge clk);
    dut.u_regs.u_gain.g_byte[5].g_used.g_bit[1].g_cell.u_bit.copy_b_reg =
        ~dut.u_regs.u_gain.g_byte[5].g_used.g_bit[1].g_cell.u_bit.copy_b_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    wait_cycles(5);
    @(negedge clk);
    dut.u_active.u_calib.g_bit[22].u_bit.copy_a_reg =
        ~dut.u_active.u_calib.g_bit[22].u_bit.copy_a_reg;
    dut.u_active.u_dense.g_bit[700].u_bit.copy_c_reg =
        ~dut.u_active.u_dense.g_bit[700].u_bit.copy_c_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    wait_cycles(5);
    if (cfg_gain[11*2+:11] !== gain_before) fail("active gain moved by a flip");

    @(negedge clk);
    dut.u_counters.g_counter[2].u_count.copy_a_reg[3] =
        ~dut.u_counters.g_counter[2].u_count.copy_a_reg[3];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    wait_cycles(5);
    @(negedge clk);
    dut.u_i2c.u_pointer.copy_c_reg[9] = ~dut.u_i2c.u_pointer.copy_c_reg[9];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    wait_cycles(5);
    @(negedge clk);
    dut.u_regs.u_held.copy_a_reg[0] = ~dut.u_regs.u_held.copy_a_reg[0];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    wait_cycles(5);
    @(negedge clk);
    dut.u_frame_counters.g_counter[1].u_count.copy_b_reg[12] =
        ~dut.u_frame_counters.g_counter[1].u_count.copy_b_reg[12];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    wait_cycles(5);
    @(negedge clk);
    dut.u_regs.g_capture[3].u_capture.copy_a_reg[2] =
        ~dut.u_regs.g_capture[3].u_capture.copy_a_reg[2];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    wait_cycles(5);
    upset_control = 4'b0101;
    wait_cycles(3);
    upset_control = 4'b0000;
    wait_cycles(5);

    reg_read(A_UPSET_CONFIG, 2);
    expect_byte(0, 8'd2, "UPSET_CONFIG_COUNT");
    expect_byte(1, 8'd8, "UPSET_CONTROL_COUNT");
    reg_read(16'h0204, 2);
    reg_read(16'h001B, 1);
    expect_byte(0, 8'd0, "OFF_WRAP_COUNT after a flip");
    reg_write1(A_COUNTER_CLEAR, 8'h30);
    reg_read(A_UPSET_CONFIG, 2);
    expect_byte(0, 8'd0, "UPSET_CONFIG_COUNT cleared");
    expect_byte(1, 8'd0, "UPSET_CONTROL_COUNT cleared");
  endtask

  // Called at the negedge of the mismatch cycle t: the region's bit alone in cycle t + 2, and
  // nothing in the cycles around it
  task automatic expect_report_pulse(input int region, input string what);
    logic [REGIONS-1:0] expected;
    int mismatch_cycle;
    mismatch_cycle = cycle;
    for (int delay = 1; delay <= 4; delay++) begin
      @(negedge clk);
      if (delay == 1) upset_control = '0;
      expected = (delay == 2) ? REGIONS'(1 << region) : '0;
      if (upset_report !== expected)
        fail($sformatf("%s: upset_report %04b in cycle t + %0d (t = %0d), expected %04b", what,
                       upset_report, cycle - mismatch_cycle, mismatch_cycle, expected));
    end
  endtask

  // One upset-control source high for one cycle
  task automatic control_pulse(input int source, input int region, input string what);
    @(negedge clk);
    upset_control[source] = 1'b1;
    expect_report_pulse(region, what);
  endtask

  // One copy of one cell per region flipped for one edge, and the counters as before
  task automatic test_upset_report();
    reg_write1(A_COUNTER_CLEAR, 8'h30);
    wait_cycles(4);
    if (upset_report !== '0) fail("upset_report set without an upset");

    // Region 0: the report entry's enable in the shadow and in the pack group's active copy
    @(negedge clk);
    dut.u_regs.u_settings.g_byte[53].g_used.g_bit[7].g_cell.u_bit.copy_c_reg =
        ~dut.u_regs.u_settings.g_byte[53].g_used.g_bit[7].g_cell.u_bit.copy_c_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    expect_report_pulse(`MT_REPORT_CONFIG, "shadow report enable flip");
    @(negedge clk);
    dut.u_active.u_pack.g_bit[17].u_bit.copy_a_reg = ~dut.u_active.u_pack.g_bit[17].u_bit.copy_a_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    expect_report_pulse(`MT_REPORT_CONFIG, "active report enable flip");
    if (cfg_field_enable[REPORT] !== 1'b0) fail("active report enable moved by a flip");

    // Regions 1 and 2 from the other units: reset synchronizer and time base, then the aligner
    control_pulse(0, `MT_REPORT_TIME, "reset synchronizer mismatch");
    control_pulse(1, `MT_REPORT_TIME, "time base mismatch");
    control_pulse(2, `MT_REPORT_ALIGN, "aligner mismatch");

    // Region 3: packer and buffer, this unit's own cells, and the report stages themselves
    control_pulse(3, `MT_REPORT_CONTROL, "packer or buffer mismatch");
    @(negedge clk);
    dut.u_check.u_stage.copy_b_reg[0] = ~dut.u_check.u_stage.copy_b_reg[0];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "table check stage flip");
    @(negedge clk);
    dut.u_region_upset.copy_a_reg[1] = ~dut.u_region_upset.copy_a_reg[1];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "stage 1 report register flip");
    @(negedge clk);
    dut.u_report_upset.copy_c_reg[0] = ~dut.u_report_upset.copy_c_reg[0];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "stage 2 report register flip");

    // Two regions in one cycle, each on its own bit
    @(negedge clk);
    upset_control[2] = 1'b1;
    dut.u_active.u_calib.g_bit[5].u_bit.copy_b_reg = ~dut.u_active.u_calib.g_bit[5].u_bit.copy_b_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    @(negedge clk);
    upset_control = '0;
    @(negedge clk);
    if (upset_report !== 4'b0101) fail($sformatf("two regions: upset_report %04b", upset_report));
    @(negedge clk);
    if (upset_report !== '0) fail("two regions: upset_report held past t + 2");
    wait_cycles(5);

    reg_read(A_UPSET_CONFIG, 2);
    expect_byte(0, 8'd3, "UPSET_CONFIG_COUNT after the report upsets");
    expect_byte(1, 8'd8, "UPSET_CONTROL_COUNT after the report upsets");
  endtask

  // New values in every group, then a commit; each group moves exactly at its position
  task automatic load_new_shadow(input int variant);
    for (int i = 0; i < 8; i++) wbuf[i] = 8'(17 * i + variant);
    reg_write(16'h0208, 8);
    reg_write(16'h0310, 8);
    reg_write(16'h0410, 8);
    reg_write(16'h0441, 2);
    reg_write(16'h0530, 8);
    reg_write(16'h0583, 2);
    reg_write(16'h0595, 2);
    wbuf[0]  = 8'h00;
    wbuf[1]  = 8'd6;
    wbuf[2]  = 8'd11;
    wbuf[3]  = 8'd5;
    wbuf[4]  = 8'h3C;
    wbuf[5]  = 8'h0A;
    wbuf[6]  = 8'd5;
    wbuf[7]  = 8'd6;
    wbuf[8]  = 8'd9;
    wbuf[9]  = 8'd2;
    wbuf[10] = 8'(8'h30 + variant);
    reg_write(16'h0100, 11);
    wbuf[0] = 8'h01;
    wbuf[1] = 8'h02;
    wbuf[2] = 8'h03;
    wbuf[3] = 8'h04;
    reg_write(16'h0110, 4);
    // Payload now 96 bits wide at bit 40
    wbuf[0] = 8'd40;
    wbuf[1] = 8'h80;
    reg_write(16'h012C, 2);
    wbuf[0] = 8'd96;
    wbuf[1] = 8'd0;
    reg_write(16'h012E, 2);
    // CRC in the last half word of the five links
    crc_enable(144);
  endtask

  function automatic logic [1156:0] group_value(input int g);
    case (g)
      0: return 1157'(dut_align);
      1: return 1157'(cfg_tag_offset);
      2: return 1157'(cfg_gain);
      3: return 1157'(dut_select);
      4: return 1157'(dut_conv);
      5: return 1157'(dut_dense);
      default: return 1157'(dut_pack);
    endcase
  endfunction

  function automatic logic [1156:0] shadow_group(input int g);
    case (g)
      0: return 1157'(exp_align());
      1: return 1157'(exp_tag());
      2: return 1157'(exp_calib());
      3: return 1157'(exp_select());
      4: return 1157'(exp_conv());
      5: return 1157'(exp_dense());
      default: return 1157'(exp_pack());
    endcase
  endfunction

  task automatic arm();
    reg_write1(A_COMMIT_CTRL, 8'h01);
  endtask

  task automatic test_commit();
    int target;
    int f;
    int fires;
    logic [7:0] status;
    logic [1156:0] old_group[7];
    int positions[7] = '{POS_ALIGN, POS_TAG, POS_CALIB, POS_SELECT, POS_CONV, POS_DENSE, POS_PACK};
    load_new_shadow(1);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "CHECK_STATUS of the new table");

    target = number_at(cycle + 6000);
    write_target(target);
    arm();
    read_status(status);
    if (status !== 8'h01) fail($sformatf("COMMIT_STATUS %02h while armed", status));
    f = token_cycle_of(target, cycle);
    fires = n_fire;
    wait_until(f);
    old_group = '{dut_align, cfg_tag_offset, cfg_gain, dut_select, dut_conv, dut_dense, dut_pack};

    // Each group holds its old value up to its position and the shadow from there on
    for (int c = f; c <= f + POS_PACK + 1; c++) begin
      wait_until(c);
      for (int g = 0; g < 7; g++) begin
        if (c < f + positions[g]) begin
          if (group_value(g) !== old_group[g])
            fail($sformatf("group %0d moved before its position", g));
        end else begin
          if (group_value(g) === old_group[g]) fail($sformatf("group %0d did not move", g));
          if (group_value(g) !== shadow_group(g))
            fail($sformatf("group %0d differs from the shadow", g));
        end
      end
    end
    if (n_fire != fires + 1 || fire_cycle != f) fail("commit did not fire at the target token");
    if (cfg_header !== 8'h31) fail("pack group not copied");
    if (cfg_payload_cap !== 9'd96) fail("payload cap not copied");
    if (cfg_field_start[9*CRC+:9] !== 9'd144 || cfg_field_enable[CRC] !== 1'b1)
      fail("CRC entry not copied");
    read_status(status);
    if (status !== 8'h02) fail($sformatf("COMMIT_STATUS %02h after the commit", status));
    check_shadow();
  endtask

  task automatic test_reject_target();
    logic [7:0] status;
    write_target(CROSSINGS);
    arm();
    read_status(status);
    if (status !== 8'h08) fail($sformatf("COMMIT_STATUS %02h after target 3564", status));
    reg_read(A_TARGET_LO, 2);
    expect_byte(0, 8'hEC, "COMMIT_TARGET_LO");
    expect_byte(1, 8'h0D, "COMMIT_TARGET_HI");
  endtask

  task automatic test_reject_check();
    int target;
    int f;
    logic [7:0] status;
    // Crossing tag field moved onto the header
    wbuf[0] = 8'd4;
    wbuf[1] = 8'h80;
    reg_write(16'h0122, 2);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h04, "CHECK_STATUS with overlapping fields");
    reg_write1(A_HEADER, 8'h44);
    target = number_at(cycle + 4000);
    write_target(target);
    arm();
    f = token_cycle_of(target, cycle);
    wait_until(f + L + 2);
    if (cfg_header === 8'h44) fail("rejected commit copied the header");
    read_status(status);
    if (status !== 8'h10) fail($sformatf("COMMIT_STATUS %02h after a failed check", status));
    wbuf[0] = 8'd8;
    wbuf[1] = 8'h80;
    reg_write(16'h0122, 2);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "CHECK_STATUS restored");
  endtask

  task automatic test_cancel();
    int target;
    int fires;
    logic [7:0] status;
    fires = n_fire;
    // Cancel with nothing armed does nothing
    reg_write1(A_COMMIT_CTRL, 8'h02);
    read_status(status);
    if (status !== 8'h10) fail($sformatf("COMMIT_STATUS %02h after an idle cancel", status));
    target = number_at(cycle + 14000);
    write_target(target);
    arm();
    // A second arm replaces the target without cancelling
    write_target((target + 1) % CROSSINGS);
    arm();
    read_status(status);
    if (status !== 8'h01) fail($sformatf("COMMIT_STATUS %02h after a second arm", status));
    // Arm and cancel together act as a cancel
    reg_write1(A_COMMIT_CTRL, 8'h03);
    read_status(status);
    if (status !== 8'h04) fail($sformatf("COMMIT_STATUS %02h after a cancel", status));
    wait_until(token_cycle_of((target + 1) % CROSSINGS, cycle) + L);
    if (n_fire != fires) fail("cancelled commit fired");
  endtask

  // Commit on a crossing reset token, with a write that meets the window
  task automatic test_window_write();
    int f;
    int x;
    logic [7:0] status;
    load_new_shadow(2);
    reg_write1(A_HEADER, 8'h11);
    // Keep the natural wrap to 0 away from this commit
    while (token_cycle_of(0, cycle) < cycle + 8000) wait_cycles(1000);
    write_target(0);
    arm();
    // Crossing reset on a token well after the write transaction has started
    f = cycle + 1600;
    while (phase_at(f) != 0) f++;
    x = f + 20;
    data_rise_at = x;
    fork
      reg_write1(A_HEADER, 8'h22);
      begin
        wait_until(f - 1);
        @(negedge clk);
        xreset_request = 1'b1;
        @(negedge clk);
        xreset_request = 1'b0;
      end
    join
    if (fire_cycle != f) fail("commit on the crossing reset token did not fire");
    if (n_window_held == 0) fail("write did not meet the window");
    wait_until(f + L + 4);
    if (cfg_header !== 8'h11) fail("write in the window reached the pack group");
    if (dut.shadow_header !== 8'h22) fail("held write not applied");
    read_status(status);
    if (status !== 8'h02) fail($sformatf("COMMIT_STATUS %02h after the window", status));
  endtask

  // Commit about lead cycles ahead; returns once the pack group has loaded
  task automatic commit_at(input int lead);
    int target;
    int fires;
    fires  = n_fire;
    target = number_at(cycle + lead);
    write_target(target);
    arm();
    wait_until(token_cycle_of(target, cycle) + POS_PACK + 2);
    if (n_fire != fires + 1) fail("commit did not fire");
  endtask

  // The armed target is the one written before the arm
  task automatic test_target_latched();
    int target;
    int target_cycle;
    int early;
    int early_cycle;
    int fires;
    logic [7:0] status;
    fires  = n_fire;
    target = number_at(cycle + 9000);
    write_target(target);
    arm();
    target_cycle = token_cycle_of(target, cycle);
    early = number_at(cycle + 3000);
    early_cycle = token_cycle_of(early, cycle);
    write_target(early);
    reg_read(A_TARGET_LO, 2);
    expect_byte(0, 8'(early), "COMMIT_TARGET_LO rewritten while armed");
    expect_byte(1, 8'(early >> 8), "COMMIT_TARGET_HI rewritten while armed");
    wait_until(early_cycle + L);
    if (n_fire != fires) fail("commit fired at the rewritten target");
    read_status(status);
    if (status !== 8'h01) fail($sformatf("COMMIT_STATUS %02h after the rewrite", status));
    wait_until(target_cycle + POS_PACK + 2);
    if (n_fire != fires + 1 || fire_cycle != target_cycle)
      fail("commit did not fire at the target latched by the arm");
  endtask

  // An arm with a bad target drops the armed commit and clears the sticky bits first
  task automatic test_reject_target_drops();
    int target_cycle;
    int fires;
    logic [7:0] status;
    fires = n_fire;
    write_target(number_at(cycle + 6000));
    arm();
    target_cycle = token_cycle_of(m_armed_target, cycle);
    write_target(4095);
    arm();
    read_status(status);
    if (status !== 8'h08) fail($sformatf("COMMIT_STATUS %02h after a bad arm while armed", status));
    wait_until(target_cycle + L);
    if (n_fire != fires) fail("commit fired after a bad arm");

    write_target(number_at(cycle + 6000));
    arm();
    reg_write1(A_COMMIT_CTRL, 8'h02);
    read_status(status);
    if (status !== 8'h04) fail($sformatf("COMMIT_STATUS %02h after a cancel", status));
    write_target(CROSSINGS);
    arm();
    read_status(status);
    if (status !== 8'h08) fail($sformatf("COMMIT_STATUS %02h after a bad arm", status));
  endtask

  task automatic discard_case(input string what, input int expected);
    int earlier;
    earlier = n_discard;
    commit_at(4000);
    if (n_discard - earlier != expected)
      fail($sformatf("%s: %0d discards, expected %0d", what, n_discard - earlier, expected));
  endtask

  // Buffer group and queue discard
  task automatic test_buffer_discard();
    discard_case("encoder commit", 0);
    reg_write1(16'h012E, 8'd100);
    discard_case("encoder commit with a new P", 0);
    if (cfg_buf_payload_cap !== 9'd100) fail("buffer group P after an encoder commit");
    restore_table();
    if (!mode_provided(1)) begin
      $display("threshold-sum is not provided in this build, its discard cases need the open mask");
      discard_case("encoder commit of the reset table", 0);
      return;
    end

    // Threshold-sum table: payload 35 to 114 and record pointer at 119
    wbuf[0] = 8'd119;
    wbuf[1] = 8'h80;
    reg_write(16'h012A, 2);
    reg_write1(16'h0100, 8'd1);
    discard_case("entering threshold-sum", 0);
    if (cfg_buf_mode !== 3'd1 || cfg_buf_payload_cap !== 9'd80)
      fail("buffer group after entering threshold-sum");
    discard_case("threshold-sum commit of identical values", 0);
    reg_write1(A_HEADER, 8'h3A);
    discard_case("threshold-sum commit of a new header", 0);
    reg_write1(16'h012E, 8'd84);
    discard_case("threshold-sum commit with a new P", 1);
    reg_write1(16'h0129, 8'h00);
    discard_case("threshold-sum commit with the module sum disabled", 1);
    reg_write1(16'h0126, 8'd27);
    discard_case("threshold-sum commit with the flags moved", 1);
    reg_write1(16'h0103, 8'd5);
    discard_case("threshold-sum commit of five links", 0);
    crc_enable(144);
    discard_case("threshold-sum commit with the CRC field enabled", 1);
    crc_enable(128);
    discard_case("threshold-sum commit with the CRC field moved", 1);
    crc_enable(-1);
    discard_case("threshold-sum commit with the CRC field disabled", 1);
    reg_write1(16'h0103, 8'd4);
    reg_write1(16'h0100, 8'd0);
    discard_case("leaving threshold-sum", 1);
    if (cfg_buf_mode !== 3'd0 || cfg_buf_payload_cap !== 9'd84)
      fail("buffer group after leaving threshold-sum");
    reg_write1(16'h0100, 8'd1);
    discard_case("entering threshold-sum again", 0);

    // AUTO_MAX_CELLS is no part of the table, and the automatic modes leave threshold-sum
    reg_write1(A_AUTO_MAX_CELLS, 8'd2);
    discard_case("threshold-sum commit of a new AUTO_MAX_CELLS", 0);
    if (cfg_buf_auto_max_cells !== 6'd2) fail("buffer group AUTO_MAX_CELLS in threshold-sum");
    if (mode_provided(6)) begin
      reg_write1(16'h0100, 8'd6);
      discard_case("leaving threshold-sum for the automatic mode", 1);
      if (cfg_buf_mode !== 3'd6 || cfg_buf_auto_max_cells !== 6'd2)
        fail("buffer group after leaving threshold-sum for the automatic mode");
      discard_case("automatic mode commit of identical values", 0);
      reg_write1(16'h0100, 8'd1);
      discard_case("entering threshold-sum from the automatic mode", 0);
    end
    reg_write1(A_AUTO_MAX_CELLS, 8'd0);
    discard_case("threshold-sum commit of AUTO_MAX_CELLS 0", 0);
    reg_write1(16'h0100, 8'd5);
    discard_case("leaving threshold-sum for encoder B", 1);
    if (cfg_buf_mode !== 3'd5) fail("buffer group after leaving threshold-sum for encoder B");
    discard_case("encoder B commit of identical values", 0);
    restore_table();
    discard_case("encoder commit of the reset table", 0);
  endtask

  // A transaction cut after the register address high byte leaves the pointer alone
  task automatic test_cut_address();
    logic acked;
    if (model_read(16'h0109) == model_read(16'h0209))
      fail("cut address case cannot tell the two pointers apart");

    reg_read(16'h0108, 1);
    i2c_start();
    send_byte({DEVICE, 1'b0}, 1'b0, 0, acked);
    send_byte(8'h02, 1'b0, 0, acked);
    if (!acked) fail("address high byte not acknowledged");
    i2c_stop();
    current_read(1);
    expect_byte(0, model_read(16'h0109), "current read after a STOP at the high byte");

    reg_read(16'h0108, 1);
    i2c_start();
    send_byte({DEVICE, 1'b0}, 1'b0, 0, acked);
    send_byte(8'h02, 1'b0, 0, acked);
    current_read(1);
    expect_byte(0, model_read(16'h0109), "current read after a START at the high byte");
  endtask

  // SDA is let go at the assertion of reset, before any clock edge
  task automatic test_sda_release_in_reset();
    logic acked;
    fork
      begin
        i2c_start();
        send_byte({DEVICE, 1'b0}, 1'b0, 0, acked);
      end
      begin
        wait (i2c_sda_oe === 1'b1);
        @(negedge clk);
        if (i2c_sda_oe !== 1'b1) fail("acknowledge not driven at the reset");
        rst_n = 1'b0;
        #0;
        #0;
        if (i2c_sda_oe !== 1'b0) fail("SDA still driven after reset was asserted");
      end
    join
    i2c_stop();
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(30);
    reg_read(A_HEADER, 1);
    expect_byte(0, 8'hA5, "HEADER after the reset");
  endtask

  // Encoder B commit: the topology bits move with the weights of their group
  task automatic test_topology_commit();
    int target;
    int f;
    logic [2:0] mode_before;
    logic [7:0] status;
    // Nibbles -8 and +7 in the first byte of each weight block
    reg_write1(16'h0400, 8'h78);
    reg_write1(16'h0500, 8'h87);
    reg_write1(16'h0100, 8'd5);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, mode_bit(5), "CHECK_STATUS of encoder B on the reset table");
    if (cfg_conv_topology !== 1'b0 || cfg_dense_topology !== 1'b0)
      fail("topology bits set before the commit");

    target = number_at(cycle + 5000);
    write_target(target);
    arm();
    f = token_cycle_of(target, cycle);
    wait_until(f);
    mode_before = cfg_mode;
    for (int c = f; c <= f + POS_PACK + 1; c++) begin
      wait_until(c);
      if (cfg_conv_topology !== (c >= f + POS_CONV)) fail("conv topology bit off its position");
      if ((cfg_conv_weight[7:0] === 8'h78) !== (c >= f + POS_CONV))
        fail("conv weights off their position");
      if (cfg_dense_topology !== (c >= f + POS_DENSE)) fail("dense topology bit off its position");
      if ((cfg_dense_weight[7:0] === 8'h87) !== (c >= f + POS_DENSE))
        fail("dense weights off their position");
      if (cfg_mode !== ((c >= f + POS_PACK) ? 3'd5 : mode_before))
        fail("pack mode off its position");
      if (cfg_buf_mode !== ((c >= f + POS_BUFFER) ? 3'd5 : mode_before))
        fail("buffer mode off its position");
    end
    read_status(status);
    if (status !== 8'h02) fail($sformatf("COMMIT_STATUS %02h after the encoder B commit", status));

    // And back to mode 0
    reg_write1(16'h0100, 8'd0);
    commit_at(4000);
    if (cfg_conv_topology !== 1'b0 || cfg_dense_topology !== 1'b0 || cfg_mode !== 3'd0)
      fail("topology bits or mode not back to encoder A");
  endtask

  // Automatic mode commits: AUTO_MAX_CELLS moves with the buffer group, and mode 7 sets the
  // topology bits like mode 5
  task automatic test_auto_commit();
    int target;
    int f;
    logic [2:0] mode_before;
    logic [7:0] status;
    reg_write1(16'h0100, 8'd7);
    reg_write1(A_AUTO_MAX_CELLS, 8'd1);
    if (!mode_provided(7)) begin
      refused_commit("automatic B mode, not provided in this build");
      reg_write1(16'h0100, 8'd0);
      reg_write1(A_AUTO_MAX_CELLS, 8'd0);
      return;
    end
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "CHECK_STATUS of automatic B on the reset table");
    target = number_at(cycle + 5000);
    write_target(target);
    arm();
    f = token_cycle_of(target, cycle);
    wait_until(f);
    mode_before = cfg_mode;
    for (int c = f; c <= f + POS_PACK + 1; c++) begin
      wait_until(c);
      if (cfg_conv_topology !== (c >= f + POS_CONV)) fail("conv topology bit off its position");
      if (cfg_dense_topology !== (c >= f + POS_DENSE)) fail("dense topology bit off its position");
      if (cfg_mode !== ((c >= f + POS_PACK) ? 3'd7 : mode_before))
        fail("pack mode off its position");
      if (cfg_buf_mode !== ((c >= f + POS_BUFFER) ? 3'd7 : mode_before))
        fail("buffer mode off its position");
      if (cfg_buf_auto_max_cells !== ((c >= f + POS_BUFFER) ? 6'd1 : 6'd0))
        fail("AUTO_MAX_CELLS off its position");
    end
    read_status(status);
    if (status !== 8'h02)
      fail($sformatf("COMMIT_STATUS %02h after the automatic B commit", status));

    // Mode 6 runs topology A
    reg_write1(16'h0100, 8'd6);
    commit_at(4000);
    if (cfg_conv_topology !== 1'b0 || cfg_dense_topology !== 1'b0 || cfg_mode !== 3'd6 ||
        cfg_buf_mode !== 3'd6)
      fail("topology bits or mode after the automatic mode commit");

    // And back to mode 0 with AUTO_MAX_CELLS 0
    reg_write1(16'h0100, 8'd0);
    reg_write1(A_AUTO_MAX_CELLS, 8'd0);
    commit_at(4000);
    if (cfg_mode !== 3'd0 || cfg_buf_auto_max_cells !== 6'd0)
      fail("mode or AUTO_MAX_CELLS not back after the automatic mode commits");
  endtask

  // A commit that fails the check changes no active copy, the topology bits included
  task automatic refused_commit(input string what);
    int target;
    logic [7:0] status;
    logic [194:0] pack_before;
    logic [464:0] conv_before;
    logic [1156:0] dense_before;
    logic [17:0] buffer_before;
    reg_read(A_CHECK_STATUS, 1);
    if (rbuf[0] == 8'h00) fail({what, ": the shadow passes the check"});
    pack_before = dut_pack;
    conv_before = dut_conv;
    dense_before = dut_dense;
    buffer_before = {cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells};
    target = number_at(cycle + 4000);
    write_target(target);
    arm();
    wait_until(token_cycle_of(target, cycle) + L + 2);
    if (dut_pack !== pack_before) fail({what, ": pack group moved"});
    if (dut_conv !== conv_before) fail({what, ": conv group moved"});
    if (dut_dense !== dense_before) fail({what, ": dense group moved"});
    if ({cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells} !== buffer_before)
      fail({what, ": buffer group moved"});
    read_status(status);
    if (status !== 8'h10) fail($sformatf("%s: COMMIT_STATUS %02h", what, status));
  endtask

  // Refused commits: mode field disabled in either encoder mode, P below 16 LW in encoder B, and
  // the flags field, the longest record and AUTO_MAX_CELLS in the automatic modes
  task automatic test_refused_modes();
    reg_write1(A_HEADER, 8'h5C);
    reg_write1(16'h0400, 8'h3C);
    reg_write1(16'h0125, 8'h00);
    reg_write1(16'h0100, 8'd0);
    refused_commit("encoder mode without a mode field");
    reg_write1(16'h0100, 8'd5);
    refused_commit("encoder B without a mode field");
    reg_write1(16'h0125, 8'h80);
    reg_write1(16'h012E, 8'd79);
    refused_commit("encoder B with P = 79 below 16 x 5");
    reg_write1(16'h012E, 8'd80);
    reg_write1(16'h0101, 8'd6);
    refused_commit("encoder B with latent width 6 and P = 80");
    reg_write1(16'h0101, 8'd5);
    reg_write1(16'h0100, 8'd6);
    reg_write1(16'h0127, 8'h00);
    refused_commit("automatic mode without a flags field");
    reg_write1(16'h0127, 8'h80);
    reg_write1(A_AUTO_MAX_CELLS, 8'd2);
    refused_commit("automatic mode with a record of 83 bits over P = 80");
    reg_write1(16'h0100, 8'd7);
    reg_write1(A_AUTO_MAX_CELLS, 8'd49);
    refused_commit("automatic B mode with AUTO_MAX_CELLS 49");
    reg_write1(A_AUTO_MAX_CELLS, 8'd0);
    reg_write1(16'h0100, 8'd0);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "CHECK_STATUS after the refused commits");
  endtask

  // One copy of each topology bit flipped: corrected, counted, never seen at the outputs
  task automatic test_topology_upsets();
    logic conv_before;
    logic dense_before;
    conv_before  = cfg_conv_topology;
    dense_before = cfg_dense_topology;
    reg_write1(A_COUNTER_CLEAR, 8'h10);
    @(negedge clk);
    dut.u_active.u_conv.g_bit[464].u_bit.copy_b_reg =
        ~dut.u_active.u_conv.g_bit[464].u_bit.copy_b_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    wait_cycles(5);
    @(negedge clk);
    dut.u_active.u_dense.g_bit[1156].u_bit.copy_a_reg =
        ~dut.u_active.u_dense.g_bit[1156].u_bit.copy_a_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    wait_cycles(5);
    if (cfg_conv_topology !== conv_before || cfg_dense_topology !== dense_before)
      fail("topology bit moved by a flip");
    reg_read(A_UPSET_CONFIG, 1);
    expect_byte(0, 8'd2, "UPSET_CONFIG_COUNT after the topology flips");
  endtask

  // Random run

  function automatic logic [15:0] random_address();
    int pick = $urandom_range(0, 99);
    if (pick < 15) return 16'h0200 + 16'($urandom_range(0, 95));
    if (pick < 30) return 16'h0300 + 16'($urandom_range(0, 95));
    if (pick < 45) return 16'h0400 + 16'($urandom_range(0, 71));
    if (pick < 65) return 16'h0500 + 16'($urandom_range(0, 159));
    if (pick < 80) return 16'h0100 + 16'($urandom_range(0, 53));
    if (pick < 88) return 16'($urandom_range(0, 16'h004C));
    if (pick < 92) return A_PATTERN_WINDOW + 16'($urandom_range(0, 16'h03FF));
    if (pick < 94) return A_SNAPSHOT_WINDOW + 16'($urandom_range(0, 16'h07FF));
    return 16'($urandom_range(0, 16'hFFFF));
  endfunction

  // Pattern generator and snapshot buffer registers

  task automatic test_test_registers();
    int pulses;
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(A_PATTERN_SOURCE, 6);
    expect_byte(0, 8'h00, "PATTERN_SOURCE_LO after reset");
    expect_byte(1, 8'h00, "PATTERN_SOURCE_HI after reset");
    expect_byte(2, 8'h04, "PATTERN_LENGTH after reset");
    expect_byte(3, 8'h00, "PATTERN_SLIP after reset");
    expect_byte(4, 8'h01, "PATTERN_HEADER after reset");
    expect_byte(5, 8'h00, "unmapped 0x013D");
    if (cfg_pattern_length !== 3'd4 || cfg_pattern_header !== 1'b1 || cfg_pattern_source !== '0)
      fail("pattern group after reset");

    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(A_SNAPSHOT_CTRL, 14);
    expect_byte(0, 8'h00, "SNAPSHOT_CTRL reads 0");
    expect_byte(1, 8'h15, "SNAPSHOT_STATUS");
    expect_byte(2, 8'h0A, "SNAPSHOT_TRIGGER_ENTRY");
    expect_byte(3, 8'h10, "SNAPSHOT_VALID");
    expect_byte(4, 8'h07, "SNAPSHOT_NEXT");
    expect_byte(5, 8'hBC, "SNAPSHOT_TRIG_CROSSING_LO");
    expect_byte(6, 8'h0A, "SNAPSHOT_TRIG_CROSSING_HI");
    expect_byte(7, 8'h00, "unmapped 0x0047");
    for (int i = 8; i < 13; i++) expect_byte(i, 8'h00, "snapshot setting after reset");
    expect_byte(13, 8'h00, "unmapped 0x004D");

    // Settings keep only their own bits, and act as soon as the write is applied
    for (int i = 0; i < 5; i++) wbuf[i] = 8'hFF;
    reg_write(A_SNAPSHOT_SOURCE, 5);
    reg_read(A_SNAPSHOT_SOURCE, 5);
    expect_byte(0, 8'h01, "SNAPSHOT_SOURCE");
    expect_byte(1, 8'h7F, "SNAPSHOT_TRIGGER");
    expect_byte(2, 8'h0F, "SNAPSHOT_POST");
    expect_byte(3, 8'hFF, "SNAPSHOT_CROSSING_LO");
    expect_byte(4, 8'h0F, "SNAPSHOT_CROSSING_HI");
    wbuf[0] = 8'h00;
    wbuf[1] = 8'h44;
    wbuf[2] = 8'h09;
    wbuf[3] = 8'hA3;
    wbuf[4] = 8'h0D;
    reg_write(A_SNAPSHOT_SOURCE, 5);
    if (cfg_snapshot_source !== 1'b0 || cfg_snapshot_trigger !== 7'h44 ||
        cfg_snapshot_post !== 4'd9 || cfg_snapshot_crossing !== 12'hDA3)
      fail("snapshot settings at the outputs");

    // Status bytes follow the snapshot's outputs
    snapshot_status = 5'h0A;
    snapshot_trigger_entry = 4'h3;
    snapshot_valid = 5'h05;
    snapshot_next = 4'hE;
    snapshot_trigger_crossing = 12'h5C1;
    reg_read(A_SNAPSHOT_STATUS, 6);
    expect_byte(0, 8'h0A, "SNAPSHOT_STATUS moved");
    expect_byte(1, 8'h03, "SNAPSHOT_TRIGGER_ENTRY moved");
    expect_byte(2, 8'h05, "SNAPSHOT_VALID moved");
    expect_byte(3, 8'h0E, "SNAPSHOT_NEXT moved");
    expect_byte(4, 8'hC1, "SNAPSHOT_TRIG_CROSSING_LO moved");
    expect_byte(5, 8'h05, "SNAPSHOT_TRIG_CROSSING_HI moved");

    // SNAPSHOT_CTRL: one cycle of each written bit in the apply cycle, checked by the model
    pulses = n_snapshot_pulses;
    reg_write1(A_SNAPSHOT_CTRL, 8'h01);
    reg_write1(A_SNAPSHOT_CTRL, 8'h02);
    reg_write1(A_SNAPSHOT_CTRL, 8'h04);
    reg_write1(A_SNAPSHOT_CTRL, 8'h07);
    reg_write1(A_SNAPSHOT_CTRL, 8'hF8);
    if (n_snapshot_pulses != pulses + 4) fail("SNAPSHOT_CTRL pulses not seen");

    // GEN_ERROR_COUNT counts, saturates and clears on bit 6 alone
    for (int i = 0; i < 3; i++) begin
      gen_error_event = 1'b1;
      @(negedge clk);
      gen_error_event = 1'b0;
      @(negedge clk);
    end
    reg_read(A_GEN_ERROR, 1);
    expect_byte(0, 8'd3, "GEN_ERROR_COUNT");
    gen_error_event = 1'b1;
    wait_cycles(300);
    gen_error_event = 1'b0;
    reg_write1(A_COUNTER_CLEAR, 8'h01);
    pulse(0, 2);
    reg_read(A_STROBE_ERR, 7);
    expect_byte(6, 8'd255, "GEN_ERROR_COUNT saturated");
    reg_write1(A_COUNTER_CLEAR, 8'h40);
    reg_read(A_STROBE_ERR, 7);
    expect_byte(0, 8'd2, "STROBE_ERR_COUNT kept by the GEN_ERROR_COUNT clear");
    expect_byte(6, 8'd0, "GEN_ERROR_COUNT cleared");
    reg_write1(A_COUNTER_CLEAR, 8'h01);
  endtask

  // PATTERN_LENGTH codes 5 to 7 fail the check, and the whole commit is rejected
  task automatic test_pattern_check();
    int target;
    int f;
    int copies;
    logic [7:0] status;
    for (int code = 0; code < 8; code++) begin
      reg_write1(A_PATTERN_LENGTH, 8'(code));
      reg_read(A_CHECK_STATUS, 1);
      expect_byte(0, code > 4 ? 8'h02 : 8'h00, $sformatf("CHECK_STATUS with PATTERN_LENGTH %0d", code));
    end
    reg_write1(A_PATTERN_LENGTH, 8'hFD);
    reg_read(A_PATTERN_LENGTH, 1);
    expect_byte(0, 8'h05, "PATTERN_LENGTH keeps bits 2:0");
    reg_write1(A_PATTERN_SOURCE, 8'h01);
    reg_write1(A_HEADER, 8'h5E);
    copies = n_pattern_copies;
    target = number_at(cycle + 4000);
    write_target(target);
    arm();
    f = token_cycle_of(target, cycle);
    wait_until(f + L + 2);
    read_status(status);
    if (status !== 8'h10) fail($sformatf("COMMIT_STATUS %02h with PATTERN_LENGTH 5", status));
    if (cfg_pattern_source !== '0 || cfg_pattern_length !== 3'd4 || cfg_header === 8'h5E ||
        n_pattern_copies != copies)
      fail("a commit rejected for PATTERN_LENGTH changed an active copy");
    reg_write1(A_PATTERN_LENGTH, 8'h04);
    reg_write1(A_PATTERN_SOURCE, 8'h00);
    reg_write1(A_HEADER, 8'hA5);
    reg_read(A_CHECK_STATUS, 1);
    expect_byte(0, 8'h00, "CHECK_STATUS with PATTERN_LENGTH restored");
  endtask

  // Arms a commit of the shadow about lead cycles ahead; f is cycle 0 of its target token
  task automatic commit_ahead(input int lead, output int f);
    int target;
    target = number_at(cycle + lead);
    write_target(target);
    arm();
    f = token_cycle_of(target, cycle);
  endtask

  // The pattern group copies in cycle 1 of the target token, with its restart mask
  task automatic pattern_commit_case(input logic [11:0] restart, input string what);
    int f;
    logic [24:0] shadow;
    logic [24:0] previous;
    shadow = exp_pattern();
    previous = m_pattern;
    commit_ahead(4000, f);
    wait_until(f);
    if (m_pattern !== previous || pattern_copy !== 1'b0) fail({what, ": copied before cycle 1"});
    @(negedge clk);
    if ({cfg_pattern_source, cfg_pattern_length, cfg_pattern_slip, cfg_pattern_header,
         cfg_pattern_tag_offset} !== shadow)
      fail({what, ": pattern group not copied for cycle 1"});
    if (pattern_copy !== 1'b1 || pattern_restart !== restart)
      fail($sformatf("%s: pattern_copy %b restart %03h, expected 1 %03h", what, pattern_copy,
                     pattern_restart, restart));
    @(negedge clk);
    if (pattern_copy !== 1'b0 || pattern_restart !== '0) fail({what, ": copy pulse too long"});
    wait_commit_quiet();
  endtask

  task automatic test_pattern_commit();
    // Link 3 to the generator with four entries, slip 8 and the stored headers
    wbuf[0] = 8'h08;
    wbuf[1] = 8'h00;
    wbuf[2] = 8'h02;
    wbuf[3] = 8'h08;
    wbuf[4] = 8'h00;
    reg_write(A_PATTERN_SOURCE, 5);
    reg_write1(16'h0108, 8'h06);
    pattern_commit_case(12'h008, "link 3 to the generator");
    if (cfg_pattern_tag_offset !== 4'd6 || cfg_tag_offset !== 4'd6) fail("TAG_OFFSET copies");
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h01, "PATTERN_STATUS while the generator owns the memory");

    // Link 10 joins and the slip changes, so link 3 restarts too
    wbuf[0] = 8'h08;
    wbuf[1] = 8'h04;
    reg_write(A_PATTERN_SOURCE, 2);
    reg_write1(16'h013B, 8'h09);
    pattern_commit_case(12'h408, "slip change with link 10 joining");

    // Length and header alone restart no link
    reg_write1(A_PATTERN_LENGTH, 8'h00);
    reg_write1(16'h013C, 8'h01);
    pattern_commit_case(12'h000, "length and header only");

    // The same slip written again restarts nothing either
    reg_write1(16'h013B, 8'h09);
    pattern_commit_case(12'h000, "slip rewritten unchanged");

    // Back to the deserializer, slip 0: both links restart
    wbuf[0] = 8'h00;
    wbuf[1] = 8'h00;
    wbuf[2] = 8'h04;
    wbuf[3] = 8'h00;
    wbuf[4] = 8'h01;
    reg_write(A_PATTERN_SOURCE, 5);
    reg_write1(16'h0108, 8'h00);
    pattern_commit_case(12'h408, "back to the deserializer");
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h00, "PATTERN_STATUS with the memory free");
  endtask

  // Window routing with the memory free
  task automatic test_windows();
    int writes;
    int reads;
    wbuf[0] = 8'h11;
    wbuf[1] = 8'h22;
    wbuf[2] = 8'h33;
    wbuf[3] = 8'h44;
    writes = n_window_writes;
    reg_write(A_PATTERN_WINDOW, 4);
    reg_write1(16'h0BEF, 8'hA7);
    if (n_window_writes != writes + 5) fail("pattern window writes not sent");
    if (gen_mem[0] !== 8'h11 || gen_mem[3] !== 8'h44 || gen_mem[10'h3EF] !== 8'hA7)
      fail("pattern window bytes not at their offsets");

    // Offsets 48 to 63 of an entry are never sent
    reg_write1(16'h0830, 8'h99);
    reg_write1(16'h0BFF, 8'h99);
    if (n_window_writes != writes + 5) fail("unmapped pattern window write sent");
    if (gen_mem[10'h030] !== pattern_initial('h30) || gen_mem[10'h3FF] !== pattern_initial('h3FF))
      fail("unmapped pattern window write reached the memory");

    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reads = n_window_reads;
    reg_read(16'h07FE, 8);
    expect_byte(0, 8'h00, "0x07FE below the window");
    expect_byte(1, 8'h00, "0x07FF below the window");
    expect_byte(2, 8'h11, "pattern byte 0x0800");
    expect_byte(5, 8'h44, "pattern byte 0x0803");
    expect_byte(6, pattern_initial(4), "pattern byte 0x0804");
    expect_byte(7, pattern_initial(5), "pattern byte 0x0805");
    reg_read(16'h0BEE, 2);
    expect_byte(0, pattern_initial('h3EE), "pattern byte 0x0BEE");
    expect_byte(1, 8'hA7, "pattern byte 0x0BEF");
    reg_read(16'h082E, 4);
    expect_byte(0, pattern_initial('h2E), "pattern byte 0x082E");
    expect_byte(1, pattern_initial('h2F), "pattern byte 0x082F");
    expect_byte(2, 8'h00, "unmapped 0x0830");
    expect_byte(3, 8'h00, "unmapped 0x0831");
    if (n_window_reads != reads + 10) fail("pattern window row requests");

    // Snapshot window, read only
    reg_read(16'h0FFF, 3);
    expect_byte(0, 8'h00, "0x0FFF below the snapshot window");
    expect_byte(1, snapshot_byte(0), "snapshot byte 0x1000");
    expect_byte(2, snapshot_byte(1), "snapshot byte 0x1001");
    reg_read(16'h17FE, 3);
    expect_byte(0, snapshot_byte('h7FE), "snapshot byte 0x17FE");
    expect_byte(1, snapshot_byte('h7FF), "snapshot byte 0x17FF");
    expect_byte(2, 8'h00, "0x1800 above the snapshot window");
    for (int i = 0; i < 4; i++) wbuf[i] = 8'h3C;
    writes = n_window_writes;
    reg_write(16'h1000, 4);
    if (n_window_writes != writes) fail("snapshot window write sent on");
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h00, "PATTERN_STATUS after free window accesses");
  endtask

  // Ownership is judged in the port cycle: c + 5 for a read, the apply cycle for a write
  task automatic test_window_refusals();
    int f;
    logic [7:0] kept;

    // A write presented before the commit that hands the memory to the generator, held through
    // the window and applied in the first cycle after it, is refused
    kept = gen_mem[10'h101];
    reg_write1(A_PATTERN_SOURCE, 8'h20);
    commit_ahead(5000, f);
    data_rise_at = f - 8;
    reg_write1(16'h0901, 8'h5B);
    wait_until(f + POS_PACK + 2);
    if (gen_mem[10'h101] !== kept) fail("held window write applied while owned");
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h03, "PATTERN_STATUS after a refused write");
    wait_commit_quiet();
    reg_write1(A_COUNTER_CLEAR, 8'h80);
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h01, "PATTERN_STATUS bit 1 cleared by COUNTER_CLEAR bit 7");

    // Read with c + 5 in the last owned cycle: refused, though the byte is taken when free
    reg_write1(A_PATTERN_SOURCE, 8'h00);
    commit_ahead(5000, f);
    read_ack_fall_at = f - 5;
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(16'h0905, 1);
    expect_byte(0, 8'h00, "read whose row request is in the last owned cycle");
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h02, "PATTERN_STATUS after a refused read");
    wait_commit_quiet();
    reg_write1(A_COUNTER_CLEAR, 8'h80);

    // Read with c + 5 in the first owned cycle: refused
    reg_write1(A_PATTERN_SOURCE, 8'h20);
    commit_ahead(5000, f);
    read_ack_fall_at = f - 4;
    foreach (rbuf[i]) rbuf[i] = 8'hEE;
    reg_read(16'h0906, 1);
    expect_byte(0, 8'h00, "read whose row request is in the first owned cycle");
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h03, "PATTERN_STATUS after a read refused in the first owned cycle");
    wait_commit_quiet();
    reg_write1(A_COUNTER_CLEAR, 8'h80);

    // A write held through the window of the commit that frees the memory is applied
    reg_write1(A_PATTERN_SOURCE, 8'h00);
    commit_ahead(5000, f);
    data_rise_at = f - 8;
    reg_write1(16'h0901, 8'h5B);
    wait_until(f + POS_PACK + 2);
    if (gen_mem[10'h101] !== 8'h5B) fail("held window write not applied once free");
    wait_commit_quiet();

    // Read with c + 5 in the last free cycle: served
    reg_write1(A_PATTERN_SOURCE, 8'h20);
    commit_ahead(5000, f);
    read_ack_fall_at = f - 5;
    reg_read(16'h0901, 1);
    expect_byte(0, 8'h5B, "read whose row request is in the last free cycle");
    wait_commit_quiet();

    // Read with c + 5 in the first free cycle: served
    reg_write1(A_PATTERN_SOURCE, 8'h00);
    commit_ahead(5000, f);
    read_ack_fall_at = f - 4;
    reg_read(16'h0901, 1);
    expect_byte(0, 8'h5B, "read whose row request is in the first free cycle");
    wait_commit_quiet();
    reg_read(A_PATTERN_STATUS, 1);
    expect_byte(0, 8'h00, "PATTERN_STATUS after the served reads");
  endtask

  // The new cells report in their regions and count as before
  task automatic test_test_upsets();
    @(negedge clk);
    dut.u_pattern.u_group.g_bit[3].u_bit.copy_b_reg = ~dut.u_pattern.u_group.g_bit[3].u_bit.copy_b_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    expect_report_pulse(`MT_REPORT_CONFIG, "pattern group flip");
    @(negedge clk);
    dut.u_test_regs.u_trigger.g_bit[2].u_bit.copy_a_reg =
        ~dut.u_test_regs.u_trigger.g_bit[2].u_bit.copy_a_reg;
    count_event(4);
    note_upset(`MT_REPORT_CONFIG, cycle);
    expect_report_pulse(`MT_REPORT_CONFIG, "snapshot setting flip");
    @(negedge clk);
    dut.u_test_regs.u_refused.copy_c_reg[0] = ~dut.u_test_regs.u_refused.copy_c_reg[0];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "refused bit flip");
    @(negedge clk);
    dut.u_windows.u_served.copy_a_reg[1] = ~dut.u_windows.u_served.copy_a_reg[1];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "window read flag flip");
    @(negedge clk);
    dut.u_test_regs.u_gen_error.g_counter[0].u_count.copy_b_reg[2] =
        ~dut.u_test_regs.u_gen_error.g_counter[0].u_count.copy_b_reg[2];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "GEN_ERROR_COUNT flip");
    @(negedge clk);
    dut.u_pattern.u_copy.copy_a_reg[12] = ~dut.u_pattern.u_copy.copy_a_reg[12];
    count_event(5);
    note_upset(`MT_REPORT_CONTROL, cycle);
    expect_report_pulse(`MT_REPORT_CONTROL, "pattern copy pulse flip");
    if (pattern_copy !== 1'b0) fail("pattern_copy moved by a flip");
    reg_read(A_UPSET_CONFIG, 2);
  endtask

  task automatic restore_table();
    wbuf[0] = 8'h00;
    wbuf[1] = 8'd5;
    wbuf[2] = 8'd16;
    wbuf[3] = 8'd4;
    reg_write(16'h0100, 4);
    wbuf[0] = 8'd3;
    wbuf[1] = 8'd4;
    reg_write(16'h0106, 2);
    for (int k = 0; k < 7; k++) begin
      wbuf[2*k]   = cfg_reset(16'h0120 + 16'(2 * k));
      wbuf[2*k+1] = cfg_reset(16'h0121 + 16'(2 * k));
    end
    wbuf[14] = 8'd80;
    wbuf[15] = 8'd0;
    wbuf[16] = 8'd0;
    wbuf[17] = 8'd0;
    wbuf[18] = 8'd0;
    wbuf[19] = 8'd0;
    wbuf[20] = 8'd0;
    wbuf[21] = 8'd0;
    reg_write(16'h0120, 22);
  endtask

  // Frame events now and then while the random run reads and clears the counters
  logic frame_noise = 1'b0;

  always @(negedge clk) begin
    if (frame_noise) begin
      for (int i = 0; i < FRAME_COUNTERS; i++) frame_event[i] = $urandom_range(0, 5) == 0;
    end
  end

  task automatic random_run();
    logic [15:0] addr;
    int n;
    int pick;
    int target;
    frame_noise = 1'b1;
    for (int action = 0; action < RANDOM_ACTIONS; action++) begin
      pick = $urandom_range(0, 99);
      addr = random_address();
      n = $urandom_range(1, 4);
      if (pick < 40) begin
        // Writes stay clear of the command registers
        if (addr <= A_COUNTER_CLEAR && addr + 16'(n) > A_COMMIT_CTRL) addr = 16'h0019;
        for (int i = 0; i < n; i++) wbuf[i] = 8'($urandom);
        reg_write(addr, n);
      end else if (pick < 75) begin
        reg_read(addr, n);
      end else if (pick < 80) begin
        current_read(n);
      end else if (pick < 85) begin
        restore_table();
      end else if (pick < 90) begin
        link_locked  = 12'($urandom);
        orbit_count  = 8'($urandom);
        phase_locked = 1'($urandom);
        reg_read(16'h0020, 4);
      end else begin
        target = number_at(cycle + 3500 + int'($urandom_range(0, 40)));
        write_target(target);
        arm();
        wait_until(token_cycle_of(target, cycle) + L + 2);
        reg_read(A_COMMIT_STATUS, 2);
      end
      check_shadow();
    end
    frame_noise = 1'b0;
    @(negedge clk);
    frame_event = '0;
  endtask

  initial begin
    void'($urandom(SEED));
    $display("mode mask %08b", MODES_PROVIDED);
    $display("cycle %0d: reset_no_ack", cycle);
    test_reset_no_ack();
    $display("cycle %0d: ids_and_unmapped", cycle);
    test_ids_and_unmapped();
    $display("cycle %0d: read_only_ignored", cycle);
    test_read_only_ignored();
    $display("cycle %0d: register_kinds", cycle);
    test_register_kinds();
    $display("cycle %0d: check_table", cycle);
    test_check_table();
    $display("cycle %0d: crc_rules", cycle);
    test_crc_rules();
    $display("cycle %0d: report_rules", cycle);
    test_report_rules();
    $display("cycle %0d: payload_rules", cycle);
    test_payload_rules();
    $display("cycle %0d: auto_rules", cycle);
    test_auto_rules();
    $display("cycle %0d: wrong_address", cycle);
    test_wrong_address();
    $display("cycle %0d: abandoned_bytes", cycle);
    test_abandoned_bytes();
    $display("cycle %0d: cut_address", cycle);
    test_cut_address();
    $display("cycle %0d: glitch_filter", cycle);
    test_glitch_filter();
    $display("cycle %0d: write_timing", cycle);
    test_write_timing();
    $display("cycle %0d: read_timing", cycle);
    test_read_timing();
    $display("cycle %0d: counters", cycle);
    test_counters();
    $display("cycle %0d: frame_counters", cycle);
    test_frame_counters();
    $display("cycle %0d: upsets", cycle);
    test_upsets();
    $display("cycle %0d: upset_report", cycle);
    test_upset_report();
    $display("cycle %0d: commit", cycle);
    test_commit();
    $display("cycle %0d: reject_target", cycle);
    test_reject_target();
    $display("cycle %0d: reject_check", cycle);
    test_reject_check();
    $display("cycle %0d: cancel", cycle);
    test_cancel();
    $display("cycle %0d: window_write", cycle);
    test_window_write();
    $display("cycle %0d: target_latched", cycle);
    test_target_latched();
    $display("cycle %0d: reject_target_drops", cycle);
    test_reject_target_drops();
    $display("cycle %0d: buffer_discard", cycle);
    test_buffer_discard();
    $display("cycle %0d: topology_commit", cycle);
    test_topology_commit();
    $display("cycle %0d: auto_commit", cycle);
    test_auto_commit();
    $display("cycle %0d: refused_modes", cycle);
    test_refused_modes();
    $display("cycle %0d: topology_upsets", cycle);
    test_topology_upsets();
    $display("cycle %0d: test_registers", cycle);
    test_test_registers();
    $display("cycle %0d: pattern_check", cycle);
    test_pattern_check();
    $display("cycle %0d: pattern_commit", cycle);
    test_pattern_commit();
    $display("cycle %0d: windows", cycle);
    test_windows();
    $display("cycle %0d: window_refusals", cycle);
    test_window_refusals();
    $display("cycle %0d: test_upsets", cycle);
    test_test_upsets();
    $display("cycle %0d: random run", cycle);
    random_run();
    wait_commit_quiet();
    $display("cycle %0d: sda_release_in_reset", cycle);
    test_sda_release_in_reset();
    if (n_fire < 2 || n_reject_check < 7) fail("commit cases not reached");
    if (mode_provided(1) && n_discard < 4) fail("discard cases not reached");
    if (n_report_bits < 20) fail("upset report cases not reached");
    if (n_pattern_copies < 8 || n_refused < 3 || n_window_reads < 12 || n_window_writes < 7)
      fail("pattern group and window cases not reached");
    $display(
        "tb_mt_cfg_rad: %0d writes applied, %0d held, %0d reads, %0d commits, %0d rejected, %0d discards",
        n_applied, n_held, n_reads, n_fire, n_reject_check, n_discard);
    $display("tb_mt_cfg_rad: %0d pattern copies, %0d window reads, %0d window writes, %0d refused",
             n_pattern_copies, n_window_reads, n_window_writes, n_refused);
    if (n_errors != 0) $fatal(1, "tb_mt_cfg_rad: %0d errors", n_errors);
    $display("PASS tb_mt_cfg_rad");
    $finish;
  end

endmodule
