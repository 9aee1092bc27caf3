// Mountaintop-CONC top level: the units and their wiring, nothing else.
// The time base starts a token per crossing and every unit acts on it at
// fixed positions, so one frame leaves per crossing exactly MT_L cycles after
// its strobe. The configuration unit owns every configuration bit.

`include "mt_defs.vh"

module mt_conc #(
    parameter MAX_LINKS = 13,
    parameter ACC_W     = 16,
    parameter BUF_DEPTH = 12
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [`MT_IN_LINKS*`MT_LINK_W-1:0] s_link_data,
    input  wire                               s_link_strobe,
    input  wire [             `MT_FCMD_W-1:0] s_fast_cmd,
    input  wire                               i2c_scl,
    input  wire                               i2c_sda_in,
    output wire                               i2c_sda_oe,
    input  wire [                        2:0] i2c_addr,
    output wire [   MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    output wire                               m_link_strobe
);

  localparam CELL_BITS = `MT_CELLS * `MT_CODE_W;
  localparam ENERGY_BITS = `MT_CELLS * `MT_ENERGY_W;
  localparam FRAC_BITS = `MT_CELLS * `MT_FRAC_W;
  localparam ACT_BITS = `MT_ACTS * `MT_ACT_W;
  localparam LATENT_BITS = `MT_LATENTS * `MT_LATENT_MAX_W;
  localparam TAG_BITS = `MT_IN_LINKS * `MT_TAG_W;
  localparam RECORD_BITS = `MT_REC_EMPTY_W + `MT_CELLS * `MT_ECODE_W;
  localparam BUF_PAYLOAD_W = `MT_BUF_PAYLOAD_W(MAX_LINKS);

  // Reset
  wire                                      core_rst_n;
  wire                                      reset_upset;

  // Token line and time base
  wire [                           `MT_L:0] tok_valid;
  wire [                           `MT_L:0] tok_commit;
  wire                                      tok_crossing_reset;
  wire [                    `MT_CNUM_W-1:0] cnum_next;
  wire                                      align_restart;
  wire                                      pack_strobe_err;
  wire                                      pack_link_err;
  wire                                      pack_train;
  wire [                    `MT_CNUM_W-1:0] crossing_number;
  wire [                               3:0] phase;
  wire                                      phase_locked;
  wire [                   `MT_ORBIT_W-1:0] orbit_count;
  wire                                      ev_strobe_err;
  wire                                      ev_fcmd_invalid;
  wire                                      ev_off_wrap;
  wire                                      ev_tag_mismatch;
  wire                                      time_base_upset;
  wire                                      commit_fire;

  // Aligner
  wire [                     CELL_BITS-1:0] cell_code;
  wire [                  `MT_IN_LINKS-1:0] link_deliver;
  wire [                  `MT_IN_LINKS-1:0] link_error;
  wire [                      TAG_BITS-1:0] link_tag;
  wire [                  `MT_IN_LINKS-1:0] link_locked;
  wire                                      aligner_upset;

  // Pattern generator to the aligner and the snapshot
  wire [       `MT_IN_LINKS*`MT_LINK_W-1:0] gen_word;
  wire [                  `MT_IN_LINKS-1:0] gen_fail_high;
  wire [                  `MT_IN_LINKS-1:0] gen_fail_low;
  wire [                  `MT_IN_LINKS-1:0] gen_parity_fail;
  wire [                  `MT_IN_LINKS-1:0] gen_predict_fail;
  wire [                  `MT_IN_LINKS-1:0] pattern_restart_link;
  wire [       `MT_IN_LINKS*`MT_LINK_W-1:0] captured_word;
  wire                                      captured_valid;
  wire [                  `MT_IN_LINKS-1:0] captured_parity_fail;
  wire [                  `MT_IN_LINKS-1:0] captured_predict_fail;

  // Datapath
  wire [                   ENERGY_BITS-1:0] energy;
  wire [                     `MT_SUM_W-1:0] sum_save;
  wire [                     `MT_SUM_W-1:0] sum_carry;
  wire [                     FRAC_BITS-1:0] fraction;
  wire [                     `MT_SUM_W-1:0] module_sum;
  wire                                      zero_sum;
  wire [                      ACT_BITS-1:0] activation;
  wire [                   LATENT_BITS-1:0] latent;
  wire [              `MT_BC_PAYLOAD_W-1:0] bc_payload;
  wire [             `MT_STC_PAYLOAD_W-1:0] stc_payload;
  wire [             `MT_RAW_PAYLOAD_W-1:0] raw_payload;
  wire                                      frame_training;
  wire [            `MT_FRAME_COUNTERS-1:0] frame_event;
  wire [                    `MT_CNUM_W-1:0] frame_crossing;
  wire                                      packer_upset;

  // Threshold-sum records and the payload buffer
  wire [                   RECORD_BITS-1:0] record;
  wire [                   `MT_START_W-1:0] record_length;
  wire [               `MT_REC_COUNT_W-1:0] record_cells;
  wire                                      buf_record;
  wire                                      buf_record_cut;
  wire [                 BUF_PAYLOAD_W-1:0] buf_payload;
  wire [                 `MT_POINTER_W-1:0] buf_pointer;
  wire                                      buf_trunc;
  wire                                      buffer_upset;
  wire                                      output_upset;
  wire [                  `MT_REPORT_W-1:0] upset_report;

  // Pattern generator settings and window
  wire [                  `MT_IN_LINKS-1:0] cfg_pattern_source;
  wire [          `MT_PATTERN_LENGTH_W-1:0] cfg_pattern_length;
  wire [            `MT_PATTERN_SLIP_W-1:0] cfg_pattern_slip;
  wire                                      cfg_pattern_header;
  wire [              `MT_TAG_OFFSET_W-1:0] cfg_pattern_tag_offset;
  wire                                      pattern_copy;
  wire [                  `MT_IN_LINKS-1:0] pattern_restart;
  wire                                      pattern_win_read;
  wire                                      pattern_win_write;
  wire [        `MT_PATTERN_WIN_ADDR_W-1:0] pattern_win_addr;
  wire [                `MT_REGISTER_W-1:0] pattern_win_wdata;
  wire [                `MT_REGISTER_W-1:0] pattern_win_rdata;
  wire                                      gen_error_event;
  wire                                      pattern_upset;

  // Snapshot settings, control and window
  wire                                      cfg_snapshot_source;
  wire [        `MT_SNAPSHOT_TRIGGER_W-1:0] cfg_snapshot_trigger;
  wire [           `MT_SNAPSHOT_POST_W-1:0] cfg_snapshot_post;
  wire [                    `MT_CNUM_W-1:0] cfg_snapshot_crossing;
  wire                                      snapshot_arm;
  wire                                      snapshot_trigger;
  wire                                      snapshot_stop;
  wire                                      snapshot_win_read;
  wire [       `MT_SNAPSHOT_WIN_ADDR_W-1:0] snapshot_win_addr;
  wire [                `MT_REGISTER_W-1:0] snapshot_win_rdata;
  wire [         `MT_SNAPSHOT_STATUS_W-1:0] snapshot_status;
  wire [          `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_trigger_entry;
  wire [          `MT_SNAPSHOT_VALID_W-1:0] snapshot_valid;
  wire [          `MT_SNAPSHOT_ENTRY_W-1:0] snapshot_next;
  wire [                    `MT_CNUM_W-1:0] snapshot_trigger_crossing;
  wire                                      snapshot_upset;

  // Active configuration
  wire [                  `MT_IN_LINKS-1:0] cfg_link_enable;
  wire [                               2:0] cfg_lock_n;
  wire [                               2:0] cfg_loss_n;
  wire [                               3:0] cfg_tag_offset;
  wire [          `MT_CELLS*`MT_GAIN_W-1:0] cfg_gain;
  wire [ `MT_CONV_WEIGHTS*`MT_WEIGHT_W-1:0] cfg_conv_weight;
  wire [       `MT_FILTERS*`MT_SHIFT_W-1:0] cfg_conv_shift;
  wire                                      cfg_conv_topology;
  wire [`MT_DENSE_WEIGHTS*`MT_WEIGHT_W-1:0] cfg_dense_weight;
  wire [       `MT_LATENTS*`MT_SCALE_W-1:0] cfg_dense_scale;
  wire [       `MT_LATENTS*`MT_SHIFT_W-1:0] cfg_dense_shift;
  wire [                      `MT_LW_W-1:0] cfg_latent_width;
  wire                                      cfg_dense_topology;
  wire [                    `MT_MODE_W-1:0] cfg_mode;
  wire [                      `MT_LW_W-1:0] cfg_pack_latent_width;
  wire [                               4:0] cfg_pack_bc_n;
  wire [                               3:0] cfg_out_links;
  wire [                               7:0] cfg_train_count;
  wire [                  `MT_HEADER_W-1:0] cfg_header;
  wire [                    `MT_LINK_W-1:0] cfg_idle_word;
  wire [                    `MT_LINK_W-1:0] cfg_train_word;
  wire [        `MT_FIELDS*`MT_START_W-1:0] cfg_field_start;
  wire [                    `MT_FIELDS-1:0] cfg_field_enable;
  wire [                   `MT_START_W-1:0] cfg_payload_cap;
  wire [        `MT_CELLS*`MT_THRESH_W-1:0] cfg_threshold;
  wire [                    `MT_MODE_W-1:0] cfg_buf_mode;
  wire [                     `MT_CAP_W-1:0] cfg_buf_payload_cap;
  wire [                `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells;
  wire                                      buf_discard;

  mt_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (core_rst_n),
      .mismatch   (reset_upset)
  );

  mt_time_base u_time_base (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_link_strobe     (s_link_strobe),
      .s_fast_cmd        (s_fast_cmd),
      .cfg_tag_offset    (cfg_tag_offset),
      .link_deliver      (link_deliver),
      .link_tag          (link_tag),
      .link_error        (link_error),
      .commit_fire       (commit_fire),
      .tok_valid         (tok_valid),
      .tok_commit        (tok_commit),
      .tok_crossing_reset(tok_crossing_reset),
      .cnum_next         (cnum_next),
      .align_restart     (align_restart),
      .pack_strobe_err   (pack_strobe_err),
      .pack_link_err     (pack_link_err),
      .pack_train        (pack_train),
      .crossing_number   (crossing_number),
      .phase             (phase),
      .phase_locked      (phase_locked),
      .orbit_count       (orbit_count),
      .ev_strobe_err     (ev_strobe_err),
      .ev_fcmd_invalid   (ev_fcmd_invalid),
      .ev_off_wrap       (ev_off_wrap),
      .ev_tag_mismatch   (ev_tag_mismatch),
      .upset             (time_base_upset)
  );

  mt_link_aligner u_link_aligner (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .s_link_data          (s_link_data),
      .s_link_strobe        (s_link_strobe),
      .tok_valid            (tok_valid),
      .align_restart        (align_restart),
      .cfg_pattern_source   (cfg_pattern_source),
      .cfg_pattern_slip     (cfg_pattern_slip),
      .gen_word             (gen_word),
      .gen_fail_high        (gen_fail_high),
      .gen_fail_low         (gen_fail_low),
      .gen_parity_fail      (gen_parity_fail),
      .gen_predict_fail     (gen_predict_fail),
      .pattern_restart_link (pattern_restart_link),
      .cfg_link_enable      (cfg_link_enable),
      .cfg_lock_n           (cfg_lock_n),
      .cfg_loss_n           (cfg_loss_n),
      .cell_code            (cell_code),
      .link_deliver         (link_deliver),
      .link_error           (link_error),
      .link_tag             (link_tag),
      .link_locked          (link_locked),
      .captured_word        (captured_word),
      .captured_valid       (captured_valid),
      .captured_parity_fail (captured_parity_fail),
      .captured_predict_fail(captured_predict_fail),
      .upset                (aligner_upset)
  );

  mt_pattern_gen u_pattern_gen (
      .clk(clk),
      .rst_n(core_rst_n),
      .tok_valid(tok_valid),
      .cnum_next(cnum_next),
      .tok_crossing_reset(tok_crossing_reset),
      .s_link_strobe(s_link_strobe),
      .cfg_pattern_source(cfg_pattern_source),
      .cfg_pattern_length(cfg_pattern_length),
      .cfg_pattern_slip(cfg_pattern_slip),
      .cfg_pattern_header(cfg_pattern_header),
      .cfg_pattern_tag_offset(cfg_pattern_tag_offset),
      .pattern_copy(pattern_copy),
      .pattern_restart(pattern_restart),
      .pattern_win_read(pattern_win_read),
      .pattern_win_write(pattern_win_write),
      .pattern_win_addr(pattern_win_addr),
      .pattern_win_wdata(pattern_win_wdata),
      .pattern_win_rdata(pattern_win_rdata),
      .gen_error_event(gen_error_event),
      .pattern_upset(pattern_upset),
      .gen_word(gen_word),
      .gen_fail_high(gen_fail_high),
      .gen_fail_low(gen_fail_low),
      .gen_parity_fail(gen_parity_fail),
      .gen_predict_fail(gen_predict_fail),
      .pattern_restart_link(pattern_restart_link)
  );

  mt_unpack_calib u_unpack_calib (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .tok_valid(tok_valid),
      .cell_code(cell_code),
      .cfg_gain (cfg_gain),
      .energy   (energy),
      .sum_save (sum_save),
      .sum_carry(sum_carry)
  );

  mt_normalizer u_normalizer (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .tok_valid (tok_valid),
      .energy    (energy),
      .sum_save  (sum_save),
      .sum_carry (sum_carry),
      .fraction  (fraction),
      .module_sum(module_sum),
      .zero_sum  (zero_sum)
  );

  mt_conv_engine #(
      .ACC_W(ACC_W)
  ) u_conv_engine (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .tok_valid        (tok_valid),
      .fraction         (fraction),
      .cfg_conv_weight  (cfg_conv_weight),
      .cfg_conv_shift   (cfg_conv_shift),
      .cfg_conv_topology(cfg_conv_topology),
      .activation       (activation)
  );

  mt_dense_quant #(
      .ACC_W(ACC_W)
  ) u_dense_quant (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .tok_valid         (tok_valid),
      .activation        (activation),
      .cfg_dense_weight  (cfg_dense_weight),
      .cfg_dense_scale   (cfg_dense_scale),
      .cfg_dense_shift   (cfg_dense_shift),
      .cfg_latent_width  (cfg_latent_width),
      .cfg_dense_topology(cfg_dense_topology),
      .latent            (latent)
  );

  mt_best_choice u_best_choice (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .tok_valid (tok_valid),
      .energy    (energy),
      .bc_payload(bc_payload)
  );

  mt_stc_repeater u_stc_repeater (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .tok_valid  (tok_valid),
      .cell_code  (cell_code),
      .energy     (energy),
      .stc_payload(stc_payload),
      .raw_payload(raw_payload)
  );

  mt_threshold_sel u_threshold_sel (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .tok_valid      (tok_valid),
      .energy         (energy),
      .cfg_threshold  (cfg_threshold),
      .crossing_number(crossing_number),
      .pack_link_err  (pack_link_err),
      .pack_strobe_err(pack_strobe_err),
      .record         (record),
      .record_length  (record_length),
      .record_cells   (record_cells)
  );

  mt_payload_buffer #(
      .MAX_LINKS(MAX_LINKS),
      .BUF_DEPTH(BUF_DEPTH),
      .PAYLOAD_W(BUF_PAYLOAD_W)
  ) u_payload_buffer (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .tok_valid             (tok_valid),
      .cfg_buf_mode          (cfg_buf_mode),
      .cfg_buf_payload_cap   (cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .buf_discard           (buf_discard),
      .pack_train            (pack_train),
      .frame_training        (frame_training),
      .record                (record),
      .record_length         (record_length),
      .record_cells          (record_cells),
      .buf_payload           (buf_payload),
      .buf_pointer           (buf_pointer),
      .buf_trunc             (buf_trunc),
      .buf_record            (buf_record),
      .buf_record_cut        (buf_record_cut),
      .upset                 (buffer_upset)
  );

  mt_packer #(
      .MAX_LINKS    (MAX_LINKS),
      .BUF_PAYLOAD_W(BUF_PAYLOAD_W)
  ) u_packer (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .tok_valid       (tok_valid),
      .pack_strobe_err (pack_strobe_err),
      .pack_link_err   (pack_link_err),
      .pack_train      (pack_train),
      .crossing_number (crossing_number),
      .module_sum      (module_sum),
      .zero_sum        (zero_sum),
      .latent          (latent),
      .bc_payload      (bc_payload),
      .stc_payload     (stc_payload),
      .raw_payload     (raw_payload),
      .buf_payload     (buf_payload),
      .buf_pointer     (buf_pointer),
      .buf_trunc       (buf_trunc),
      .buf_record      (buf_record),
      .buf_record_cut  (buf_record_cut),
      .cfg_mode        (cfg_mode),
      .cfg_latent_width(cfg_pack_latent_width),
      .cfg_bc_n        (cfg_pack_bc_n),
      .cfg_out_links   (cfg_out_links),
      .cfg_train_count (cfg_train_count),
      .cfg_header      (cfg_header),
      .cfg_idle_word   (cfg_idle_word),
      .cfg_train_word  (cfg_train_word),
      .cfg_field_start (cfg_field_start),
      .cfg_field_enable(cfg_field_enable),
      .cfg_payload_cap (cfg_payload_cap),
      .upset_report    (upset_report),
      .m_link_data     (m_link_data),
      .m_link_strobe   (m_link_strobe),
      .frame_training  (frame_training),
      .frame_event     (frame_event),
      .frame_crossing  (frame_crossing),
      .upset           (packer_upset)
  );

  mt_snapshot #(
      .MAX_LINKS(MAX_LINKS)
  ) u_snapshot (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .tok_valid                (tok_valid),
      .tok_crossing_reset       (tok_crossing_reset),
      .cnum_next                (cnum_next),
      .link_error               (link_error),
      .captured_word            (captured_word),
      .captured_valid           (captured_valid),
      .captured_parity_fail     (captured_parity_fail),
      .captured_predict_fail    (captured_predict_fail),
      .m_link_data              (m_link_data),
      .m_link_strobe            (m_link_strobe),
      .frame_training           (frame_training),
      .frame_event              (frame_event),
      .frame_crossing           (frame_crossing),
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
      .snapshot_trigger_crossing(snapshot_trigger_crossing),
      .snapshot_upset           (snapshot_upset)
  );

  // The buffer and the snapshot share the packer's control upset input,
  // because the unit counts any of them as one event.
  assign output_upset = packer_upset | buffer_upset | snapshot_upset;

  // The sorter takes N from the pack group in the packer, and the unit counts
  // its own upsets, so those outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  mt_cfg_rad #(
      .MAX_LINKS(MAX_LINKS),
      .BUF_DEPTH(BUF_DEPTH),
      .ACC_W    (ACC_W)
  ) u_cfg_rad (
      .clk(clk),
      .rst_n(core_rst_n),
      .i2c_scl(i2c_scl),
      .i2c_sda_in(i2c_sda_in),
      .i2c_addr(i2c_addr),
      .i2c_sda_oe(i2c_sda_oe),
      .tok_valid(tok_valid),
      .tok_commit(tok_commit),
      .phase(phase),
      .cnum_next(cnum_next),
      .tok_crossing_reset(tok_crossing_reset),
      .commit_fire(commit_fire),
      .ev_strobe_err(ev_strobe_err),
      .ev_fcmd_invalid(ev_fcmd_invalid),
      .ev_off_wrap(ev_off_wrap),
      .ev_tag_mismatch(ev_tag_mismatch),
      .link_locked(link_locked),
      .phase_locked(phase_locked),
      .orbit_count(orbit_count),
      .upset_control({output_upset, aligner_upset | pattern_upset, time_base_upset, reset_upset}),
      .frame_event(frame_event),
      .cfg_link_enable(cfg_link_enable),
      .cfg_lock_n(cfg_lock_n),
      .cfg_loss_n(cfg_loss_n),
      .cfg_tag_offset(cfg_tag_offset),
      .cfg_gain(cfg_gain),
      .cfg_threshold(cfg_threshold),
      .cfg_select_bc_n(),
      .cfg_conv_weight(cfg_conv_weight),
      .cfg_conv_shift(cfg_conv_shift),
      .cfg_conv_topology(cfg_conv_topology),
      .cfg_dense_weight(cfg_dense_weight),
      .cfg_dense_scale(cfg_dense_scale),
      .cfg_dense_shift(cfg_dense_shift),
      .cfg_latent_width(cfg_latent_width),
      .cfg_dense_topology(cfg_dense_topology),
      .cfg_mode(cfg_mode),
      .cfg_pack_latent_width(cfg_pack_latent_width),
      .cfg_pack_bc_n(cfg_pack_bc_n),
      .cfg_out_links(cfg_out_links),
      .cfg_train_count(cfg_train_count),
      .cfg_header(cfg_header),
      .cfg_idle_word(cfg_idle_word),
      .cfg_train_word(cfg_train_word),
      .cfg_field_start(cfg_field_start),
      .cfg_field_enable(cfg_field_enable),
      .cfg_payload_cap(cfg_payload_cap),
      .upset(),
      .upset_report(upset_report),
      .cfg_buf_mode(cfg_buf_mode),
      .cfg_buf_payload_cap(cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .buf_discard(buf_discard),
      .cfg_pattern_source(cfg_pattern_source),
      .cfg_pattern_length(cfg_pattern_length),
      .cfg_pattern_slip(cfg_pattern_slip),
      .cfg_pattern_header(cfg_pattern_header),
      .cfg_pattern_tag_offset(cfg_pattern_tag_offset),
      .pattern_copy(pattern_copy),
      .pattern_restart(pattern_restart),
      .pattern_win_read(pattern_win_read),
      .pattern_win_write(pattern_win_write),
      .pattern_win_addr(pattern_win_addr),
      .pattern_win_wdata(pattern_win_wdata),
      .pattern_win_rdata(pattern_win_rdata),
      .gen_error_event(gen_error_event),
      .cfg_snapshot_source(cfg_snapshot_source),
      .cfg_snapshot_trigger(cfg_snapshot_trigger),
      .cfg_snapshot_post(cfg_snapshot_post),
      .cfg_snapshot_crossing(cfg_snapshot_crossing),
      .snapshot_arm(snapshot_arm),
      .snapshot_trigger(snapshot_trigger),
      .snapshot_stop(snapshot_stop),
      .snapshot_win_read(snapshot_win_read),
      .snapshot_win_addr(snapshot_win_addr),
      .snapshot_win_rdata(snapshot_win_rdata),
      .snapshot_status(snapshot_status),
      .snapshot_trigger_entry(snapshot_trigger_entry),
      .snapshot_valid(snapshot_valid),
      .snapshot_next(snapshot_next),
      .snapshot_trigger_crossing(snapshot_trigger_crossing)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
