// Unit invariants: active copies move only at their commit positions
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_cfg_rad_checker (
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
    input logic [  174:0] pack_group,
    input logic [   11:0] buffer_group,
    input logic [    2:0] buffer_mode,
    input logic           buf_discard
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

endmodule

bind mt_cfg_rad mt_cfg_rad_checker u_mt_cfg_rad_checker (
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
    .buffer_group({cfg_buf_mode, cfg_buf_payload_cap}),
    .buffer_mode(cfg_buf_mode),
    .buf_discard(buf_discard)
);
