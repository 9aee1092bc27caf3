// Unit invariants: active copies move only at their commit positions, CHECK_STATUS follows the
// check rules of the shadow, the frame counters count, saturate and clear, and the upset report
// repeats each region's mismatches two cycles later
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_cfg_rad_checker #(
    parameter int MAX_LINKS = 13
) (
    input logic           clk,
    input logic           rst_n,
    input logic [`MT_L:0] tok_valid,
    input logic [`MT_L:0] tok_commit,
    input logic           commit_fire,
    input logic           i2c_sda_oe,
    input logic [   17:0] align_group,
    input logic [    3:0] tag_group,
    input logic [  527:0] calib_group,
    input logic [  580:0] select_group,
    input logic [  464:0] conv_group,
    input logic [ 1156:0] dense_group,
    input logic [  194:0] pack_group,
    input logic [   17:0] buffer_group,
    input logic [    2:0] buffer_mode,
    input logic           buf_discard,
    input logic [    2:0] shadow_mode,
    input logic [    3:0] shadow_latent_width,
    input logic [    4:0] shadow_bc_n,
    input logic [    3:0] shadow_out_links,
    input logic [    2:0] shadow_lock_n,
    input logic [    2:0] shadow_loss_n,
    input logic [   80:0] shadow_field_start,
    input logic [    8:0] shadow_field_enable,
    input logic [    8:0] shadow_payload_cap,
    input logic [    5:0] shadow_auto_max_cells,
    input logic [    2:0] shadow_pattern_length,
    input logic [    5:0] check_status,
    input logic [    4:0] frame_event,
    input logic [    4:0] frame_clear,
    input logic [   79:0] frame_count,
    input logic [   14:0] config_mismatch,
    input logic [    3:0] upset_control,
    input logic           unit_upset,
    input logic [    3:0] upset_report
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // The discard compares the shadow with the pack group before that group loads
  initial begin
    buffer_with_pack : assert (`MT_TP_BUFFER == `MT_TP_PACK);
  end

  `MT_ANTECEDENT(mt_cfg_rad_checker, fire_on_token, clk, !rst_n || !reset_seen, commit_fire)
  fire_on_token :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_fire |-> tok_valid[0]);

  `MT_ANTECEDENT(mt_cfg_rad_checker, fire_outside_window, clk, !rst_n || !reset_seen, commit_fire)
  fire_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_fire |-> !(|tok_commit[`MT_TP_PACK-1:1]));

  `MT_ANTECEDENT(mt_cfg_rad_checker, no_ack_in_reset, clk, 1'b0, !rst_n)
  no_ack_in_reset :
  assert property (@(posedge clk) !rst_n |-> !i2c_sda_oe);

  `MT_ANTECEDENT(mt_cfg_rad_checker, align_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && align_group != $past(align_group))
  align_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && align_group != $past(
      align_group
  ) |-> $past(
      tok_commit[`MT_TP_ALIGN_CFG-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, tag_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && tag_group != $past(tag_group))
  tag_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && tag_group != $past(
      tag_group
  ) |-> $past(
      tok_commit[`MT_TP_TAG_CFG-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, calib_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && calib_group != $past(calib_group))
  calib_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && calib_group != $past(
      calib_group
  ) |-> $past(
      tok_commit[`MT_TP_CALIB-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, select_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && select_group != $past(select_group))
  select_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && select_group != $past(
      select_group
  ) |-> $past(
      tok_commit[`MT_TP_SELECT-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, conv_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && conv_group != $past(conv_group))
  conv_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && conv_group != $past(
      conv_group
  ) |-> $past(
      tok_commit[`MT_TP_CONV-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, dense_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && dense_group != $past(dense_group))
  dense_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && dense_group != $past(
      dense_group
  ) |-> $past(
      tok_commit[`MT_TP_DENSE-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, pack_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && pack_group != $past(pack_group))
  pack_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && pack_group != $past(
      pack_group
  ) |-> $past(
      tok_commit[`MT_TP_PACK-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, buffer_at_position, clk, !rst_n || !reset_seen, $past(rst_n)
                 && buffer_group != $past(buffer_group))
  buffer_at_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && buffer_group != $past(
      buffer_group
  ) |-> $past(
      tok_commit[`MT_TP_BUFFER-1]
  ));

  `MT_ANTECEDENT(mt_cfg_rad_checker, discard_at_load, clk, !rst_n || !reset_seen, buf_discard)
  discard_at_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) buf_discard |-> tok_commit[`MT_TP_BUFFER-1]);

  `MT_ANTECEDENT(mt_cfg_rad_checker, discard_leaves_threshold_sum, clk, !rst_n || !reset_seen,
                 buf_discard)
  discard_leaves_threshold_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      buf_discard |-> buffer_mode == `MT_MODE_THRESHOLD);

  // Check rules of the mode and ranges, and of the payload, from the shadow two cycles before
  localparam logic [7:0] MODES_PROVIDED = `MT_MODES_PROVIDED;

  logic auto_mode;
  logic latent_mode;
  logic mode_bad;
  logic setting_bad;
  logic payload_bad;
  logic crc_start_bad;
  int   payload_width;

  always_comb begin
    auto_mode = shadow_mode == `MT_MODE_AUTO || shadow_mode == `MT_MODE_AUTO_B;
    latent_mode = shadow_mode == `MT_MODE_ENCODER || shadow_mode == `MT_MODE_ENCODER_B || auto_mode;
    mode_bad = !MODES_PROVIDED[shadow_mode];
    setting_bad = shadow_latent_width < `MT_LW_MIN || shadow_latent_width > `MT_LW_MAX ||
        shadow_bc_n < `MT_BC_N_MIN || shadow_bc_n > `MT_BC_N_MAX || shadow_out_links < 1 ||
        int'(shadow_out_links) > MAX_LINKS || shadow_lock_n < 1 || shadow_loss_n < 2 ||
        auto_mode && shadow_auto_max_cells > `MT_CELLS ||
        shadow_pattern_length > `MT_PATTERN_LENGTH_MAX;
    case (shadow_mode)
      `MT_MODE_THRESHOLD: payload_width = int'(shadow_payload_cap);
      `MT_MODE_BEST_CHOICE: payload_width = `MT_BC_PAIR_W * int'(shadow_bc_n);
      `MT_MODE_STC: payload_width = `MT_STC_PAYLOAD_W;
      `MT_MODE_REPEATER: payload_width = `MT_RAW_PAYLOAD_W;
      default: payload_width = `MT_LATENTS * int'(shadow_latent_width);
    endcase
    payload_bad = !shadow_field_enable[`MT_FIELD_PAYLOAD] ||
        payload_width > int'(shadow_payload_cap) ||
        shadow_mode == `MT_MODE_THRESHOLD && (!shadow_field_enable[`MT_FIELD_POINTER] ||
        shadow_payload_cap < `MT_REC_EMPTY_W) ||
        latent_mode && !shadow_field_enable[`MT_FIELD_MODE] ||
        auto_mode && (!shadow_field_enable[`MT_FIELD_FLAGS] ||
        `MT_REC_EMPTY_W + `MT_ECODE_W * int'(shadow_auto_max_cells) > int'(shadow_payload_cap));
    crc_start_bad = shadow_field_enable[`MT_FIELD_CRC] &&
        shadow_field_start[`MT_START_W*`MT_FIELD_CRC+:`MT_START_W] % `MT_CRC_ALIGN != 0;
  end

  // The status follows the shadow two cycles later, so the expected bits take two registers too,
  // and are compared from the second cycle after reset
  logic [1:0] checked_cycles;
  logic [3:0] rules_reg;
  logic [3:0] rules_expected;

  always_ff @(posedge clk) begin
    rules_reg      <= {crc_start_bad, payload_bad, setting_bad, mode_bad};
    rules_expected <= rules_reg;
    if (!rst_n) begin
      checked_cycles <= '0;
    end else if (checked_cycles != 2'd2) begin
      checked_cycles <= checked_cycles + 1'b1;
    end
  end

  `MT_ANTECEDENT(mt_cfg_rad_checker, check_mode_rule, clk, !rst_n || !reset_seen,
                 checked_cycles == 2'd2)
  check_mode_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      checked_cycles == 2'd2 |-> check_status[`MT_CHECK_MODE] == rules_expected[0])
  else
    $error(
        "CHECK_STATUS bit 0 is %0b, the mode mask gives %0b",
        check_status[`MT_CHECK_MODE],
        rules_expected[0]
    );

  `MT_ANTECEDENT(mt_cfg_rad_checker, check_setting_rule, clk, !rst_n || !reset_seen,
                 checked_cycles == 2'd2)
  check_setting_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      checked_cycles == 2'd2 |-> check_status[`MT_CHECK_SETTING] == rules_expected[1])
  else
    $error(
        "CHECK_STATUS bit 1 is %0b, the ranges give %0b",
        check_status[`MT_CHECK_SETTING],
        rules_expected[1]
    );

  `MT_ANTECEDENT(mt_cfg_rad_checker, check_payload_rule, clk, !rst_n || !reset_seen,
                 checked_cycles == 2'd2)
  check_payload_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      checked_cycles == 2'd2 |-> check_status[`MT_CHECK_PAYLOAD] == rules_expected[2])
  else
    $error(
        "CHECK_STATUS bit 4 is %0b, the payload rules give %0b",
        check_status[`MT_CHECK_PAYLOAD],
        rules_expected[2]
    );

  `MT_ANTECEDENT(mt_cfg_rad_checker, check_crc_start_rule, clk, !rst_n || !reset_seen,
                 checked_cycles == 2'd2 && rules_expected[3])
  check_crc_start_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      checked_cycles == 2'd2 |-> check_status[`MT_CHECK_CRC_START] == rules_expected[3])
  else
    $error(
        "CHECK_STATUS bit 5 is %0b, the CRC start gives %0b",
        check_status[`MT_CHECK_CRC_START],
        rules_expected[3]
    );

  // Frame counters: a clear wins, an event adds one up to 65,535, and nothing else moves them
  localparam int FRAME_COUNT_W = `MT_FRAME_COUNTER_W;
  localparam logic [FRAME_COUNT_W-1:0] FRAME_COUNT_MAX = '1;

  // We keep the previous counts in a flop of our own outside the loop. Verilator gives $past
  // and flops declared in a generate loop one shared register, so every iteration would see
  // another counter's history.
  logic [FRAME_COUNT_W*`MT_FRAME_COUNTERS-1:0] frame_count_before;

  always_ff @(posedge clk) begin
    frame_count_before <= frame_count;
  end

  // Nothing is declared inside the loop, because Verilator mixed up the iterations' own signals
  `define MT_FRAME_COUNT frame_count[FRAME_COUNT_W*counter+:FRAME_COUNT_W]
  `define MT_FRAME_COUNT_BEFORE frame_count_before[FRAME_COUNT_W*counter+:FRAME_COUNT_W]

  for (genvar counter = 0; counter < `MT_FRAME_COUNTERS; counter++) begin : g_frame_counter
    `MT_ANTECEDENT(mt_cfg_rad_checker, frame_clear_wins, clk, !rst_n || !reset_seen,
                   frame_clear[counter])
    frame_clear_wins :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        frame_clear[counter] |=> `MT_FRAME_COUNT == '0)
    else $error("frame counter %0d is %0d after a clear", counter, $sampled(`MT_FRAME_COUNT));

    `MT_ANTECEDENT(mt_cfg_rad_checker, frame_event_counted, clk, !rst_n || !reset_seen,
                   !frame_clear[counter] && frame_event[counter])
    frame_event_counted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !frame_clear[counter] && frame_event[counter] |=>
        `MT_FRAME_COUNT == ((`MT_FRAME_COUNT_BEFORE == FRAME_COUNT_MAX) ? FRAME_COUNT_MAX : `MT_FRAME_COUNT_BEFORE + 1'b1))
    else $error("frame counter %0d is %0d after an event at %0d", counter, $sampled(`MT_FRAME_COUNT),
                $sampled(`MT_FRAME_COUNT_BEFORE));

    `MT_ANTECEDENT(mt_cfg_rad_checker, frame_count_held, clk, !rst_n || !reset_seen,
                   !frame_clear[counter] && !frame_event[counter])
    frame_count_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !frame_clear[counter] && !frame_event[counter] |=> `MT_FRAME_COUNT == `MT_FRAME_COUNT_BEFORE)
    else $error("frame counter %0d moved from %0d to %0d without an event", counter,
                $sampled(`MT_FRAME_COUNT_BEFORE), $sampled(`MT_FRAME_COUNT));
  end

  `undef MT_FRAME_COUNT
  `undef MT_FRAME_COUNT_BEFORE

  // Upset report: each region's mismatches of cycle t, and only those, on its bit in cycle t + 2.
  // The report stages are triplicated, so a flip of one of their own copies leaves the vote
  // as it is and shows up in region 3 two cycles later.
  logic [`MT_REPORT_W-1:0] region_mismatch;
  logic [`MT_REPORT_W-1:0] region_reg;
  logic [`MT_REPORT_W-1:0] region_expected;
  logic [             1:0] run_cycles;

  always_comb begin
    region_mismatch[`MT_REPORT_CONFIG]  = |config_mismatch;
    region_mismatch[`MT_REPORT_TIME]    = upset_control[0] | upset_control[1];
    region_mismatch[`MT_REPORT_ALIGN]   = upset_control[2];
    region_mismatch[`MT_REPORT_CONTROL] = upset_control[3] | unit_upset;
  end

  always_ff @(posedge clk) begin
    region_reg      <= region_mismatch;
    region_expected <= region_reg;
    run_cycles      <= {run_cycles[0], rst_n};
  end

  `MT_ANTECEDENT(mt_cfg_rad_checker, report_follows_regions, clk, !rst_n || !reset_seen,
                 &run_cycles && |region_expected)
  report_follows_regions :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      &run_cycles |-> upset_report == region_expected)
  else
    $error(
        "upset_report is %04b, the region mismatches two cycles before give %04b",
        $sampled(upset_report),
        $sampled(region_expected)
    );

  // reset_seen is taken sampled in the antecedent as well, because the edge that first sees reset
  // sets it while upset_report still holds its random start.
  `MT_ANTECEDENT(mt_cfg_rad_checker, report_clear_after_reset, clk, !reset_seen,
                 reset_seen && !(&run_cycles))
  report_clear_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      reset_seen && !(&run_cycles) |-> upset_report == '0);

endmodule

bind mt_cfg_rad mt_cfg_rad_checker #(
    .MAX_LINKS(MAX_LINKS)
) u_mt_cfg_rad_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .tok_commit(tok_commit),
    .commit_fire(commit_fire),
    .i2c_sda_oe(i2c_sda_oe),
    .align_group({cfg_link_enable, cfg_lock_n, cfg_loss_n}),
    .tag_group(cfg_tag_offset),
    .calib_group(cfg_gain),
    .select_group({cfg_threshold, cfg_select_bc_n}),
    .conv_group({cfg_conv_topology, cfg_conv_weight, cfg_conv_shift}),
    .dense_group({
      cfg_dense_topology, cfg_dense_weight, cfg_dense_scale, cfg_dense_shift, cfg_latent_width
    }),
    .pack_group({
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
    }),
    .buffer_group({cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells}),
    .buffer_mode(cfg_buf_mode),
    .buf_discard(buf_discard),
    .shadow_mode(shadow_mode),
    .shadow_latent_width(shadow_latent_width),
    .shadow_bc_n(shadow_bc_n),
    .shadow_out_links(shadow_out_links),
    .shadow_lock_n(shadow_lock_n),
    .shadow_loss_n(shadow_loss_n),
    .shadow_field_start(shadow_field_start),
    .shadow_field_enable(shadow_field_enable),
    .shadow_payload_cap(shadow_payload_cap),
    .shadow_auto_max_cells(shadow_auto_max_cells),
    .shadow_pattern_length(shadow_pattern_length),
    .check_status(check_status),
    .frame_event(frame_event),
    .frame_clear(frame_clear),
    .frame_count(frame_count),
    .config_mismatch({snapshot_settings_mismatch, pattern_mismatch, active_mismatch, shadow_mismatch}),
    .upset_control(upset_control),
    .unit_upset(upset),
    .upset_report(upset_report)
);
