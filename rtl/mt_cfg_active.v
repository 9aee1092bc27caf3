// Active configuration, one copy per reading unit. Each group loads the whole shadow of its fields
// at the end of the cycle in which the commit token sits one position before the group's position,
// so the target crossing and every later one see the new values from that position on.
// buf_discard tells the payload buffer that a commit drops its queued records. Of MODE the conv
// and dense groups keep one bit each, set in the two modes that run encoder topology B (5 and 7).
`include "mt_defs.vh"

module mt_cfg_active (
    input  wire                                      clk,
    input  wire                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the load positions of the groups are taken from the commit token line
    input  wire [                           `MT_L:0] tok_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                    `MT_MODE_W-1:0] shadow_mode,
    input  wire [                      `MT_LW_W-1:0] shadow_latent_width,
    input  wire [                    `MT_BC_N_W-1:0] shadow_bc_n,
    input  wire [               `MT_OUT_LINKS_W-1:0] shadow_out_links,
    input  wire [                  `MT_IN_LINKS-1:0] shadow_link_enable,
    input  wire [                     `MT_RUN_W-1:0] shadow_lock_n,
    input  wire [                    `MT_LOSS_W-1:0] shadow_loss_n,
    input  wire [              `MT_TAG_OFFSET_W-1:0] shadow_tag_offset,
    input  wire [             `MT_TRAIN_COUNT_W-1:0] shadow_train_count,
    input  wire [                  `MT_HEADER_W-1:0] shadow_header,
    input  wire [                    `MT_LINK_W-1:0] shadow_idle_word,
    input  wire [                    `MT_LINK_W-1:0] shadow_train_word,
    input  wire [        `MT_FIELDS*`MT_START_W-1:0] shadow_field_start,
    input  wire [                    `MT_FIELDS-1:0] shadow_field_enable,
    input  wire [                     `MT_CAP_W-1:0] shadow_payload_cap,
    input  wire [                `MT_AUTO_MAX_W-1:0] shadow_auto_max_cells,
    input  wire [          `MT_CELLS*`MT_GAIN_W-1:0] shadow_gain,
    input  wire [        `MT_CELLS*`MT_THRESH_W-1:0] shadow_threshold,
    input  wire [ `MT_CONV_WEIGHTS*`MT_WEIGHT_W-1:0] shadow_conv_weight,
    input  wire [       `MT_FILTERS*`MT_SHIFT_W-1:0] shadow_conv_shift,
    input  wire [`MT_DENSE_WEIGHTS*`MT_WEIGHT_W-1:0] shadow_dense_weight,
    input  wire [       `MT_LATENTS*`MT_SCALE_W-1:0] shadow_dense_scale,
    input  wire [       `MT_LATENTS*`MT_SHIFT_W-1:0] shadow_dense_shift,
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
    output wire [                    `MT_MODE_W-1:0] cfg_buf_mode,
    output wire [                     `MT_CAP_W-1:0] cfg_buf_payload_cap,
    output wire [                `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    output wire                                      buf_discard,
    output wire [             `MT_CONFIG_GROUPS-1:0] active_mismatch
);

  // Group order in active_mismatch
  localparam GROUP_ALIGN = 0;
  localparam GROUP_TAG = 1;
  localparam GROUP_CALIB = 2;
  localparam GROUP_SELECT = 3;
  localparam GROUP_CONV = 4;
  localparam GROUP_DENSE = 5;
  localparam GROUP_PACK = 6;
  localparam GROUP_BUFFER = 7;

  localparam ALIGN_W = `MT_IN_LINKS + `MT_RUN_W + `MT_LOSS_W;
  localparam TAG_W = `MT_TAG_OFFSET_W;
  localparam CALIB_W = `MT_CELLS * `MT_GAIN_W;
  localparam SELECT_W = `MT_CELLS * `MT_THRESH_W + `MT_BC_N_W;
  localparam CONV_W = 1 + `MT_CONV_WEIGHTS * `MT_WEIGHT_W + `MT_FILTERS * `MT_SHIFT_W;
  localparam DENSE_W = 1 + `MT_DENSE_WEIGHTS * `MT_WEIGHT_W +
      `MT_LATENTS * (`MT_SCALE_W + `MT_SHIFT_W) + `MT_LW_W;
  localparam PACK_W = `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W + `MT_TRAIN_COUNT_W +
      `MT_HEADER_W + 2 * `MT_LINK_W + `MT_FIELDS * (`MT_START_W + 1) + `MT_CAP_W;
  localparam BUFFER_W = `MT_MODE_W + `MT_CAP_W + `MT_AUTO_MAX_W;

  localparam [ALIGN_W-1:0] ALIGN_RESET = {`MT_RST_LINK_ENABLE, `MT_RST_LOCK_N, `MT_RST_LOSS_N};
  localparam [TAG_W-1:0] TAG_RESET = `MT_RST_TAG_OFFSET;
  localparam [CALIB_W-1:0] CALIB_RESET = {`MT_CELLS{`MT_RST_GAIN}};
  localparam [SELECT_W-1:0] SELECT_RESET = {{`MT_CELLS{`MT_RST_THRESH}}, `MT_RST_BC_N};
  localparam [0:0] TOPOLOGY_RESET = (`MT_RST_MODE == `MT_MODE_ENCODER_B) |
      (`MT_RST_MODE == `MT_MODE_AUTO_B);
  localparam [CONV_W-1:0] CONV_RESET = {
    TOPOLOGY_RESET, {`MT_CONV_WEIGHTS * `MT_WEIGHT_W{1'b0}}, {`MT_FILTERS{`MT_RST_CONV_SHIFT}}
  };
  localparam [DENSE_W-1:0] DENSE_RESET = {
    TOPOLOGY_RESET,
    {`MT_DENSE_WEIGHTS * `MT_WEIGHT_W{1'b0}},
    {`MT_LATENTS{`MT_RST_DENSE_SCALE}},
    {`MT_LATENTS{`MT_RST_DENSE_SHIFT}},
    `MT_RST_LATENT_WIDTH
  };
  localparam [PACK_W-1:0] PACK_RESET = {
    `MT_RST_MODE,
    `MT_RST_LATENT_WIDTH,
    `MT_RST_BC_N,
    `MT_RST_OUT_LINKS,
    `MT_RST_TRAIN_COUNT,
    `MT_RST_HEADER,
    `MT_RST_IDLE_WORD,
    `MT_RST_TRAIN_WORD,
    `MT_RST_START_REPORT,
    `MT_RST_START_CRC,
    `MT_RST_START_PAYLOAD,
    `MT_RST_START_POINTER,
    `MT_RST_START_SUM,
    `MT_RST_START_FLAGS,
    `MT_RST_START_MODE,
    `MT_RST_START_TAG,
    `MT_RST_START_HEADER,
    `MT_RST_FIELD_ENABLE,
    `MT_RST_PAYLOAD_CAP
  };
  localparam [BUFFER_W-1:0] BUFFER_RESET = {
    `MT_RST_MODE, `MT_RST_PAYLOAD_CAP, `MT_RST_AUTO_MAX_CELLS
  };

  // Encoder topology
  wire topology_b;

  assign topology_b = (shadow_mode == `MT_MODE_ENCODER_B) | (shadow_mode == `MT_MODE_AUTO_B);

  // Link aligner
  mt_cfg_copy #(
      .WIDTH      (ALIGN_W),
      .RESET_VALUE(ALIGN_RESET)
  ) u_align (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (tok_commit[`MT_TP_ALIGN_CFG-1]),
      .d       ({shadow_link_enable, shadow_lock_n, shadow_loss_n}),
      .q       ({cfg_link_enable, cfg_lock_n, cfg_loss_n}),
      .mismatch(active_mismatch[GROUP_ALIGN])
  );

  // Time base
  mt_cfg_copy #(
      .WIDTH      (TAG_W),
      .RESET_VALUE(TAG_RESET)
  ) u_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (tok_commit[`MT_TP_TAG_CFG-1]),
      .d       (shadow_tag_offset),
      .q       (cfg_tag_offset),
      .mismatch(active_mismatch[GROUP_TAG])
  );

  // Calibration
  mt_cfg_copy #(
      .WIDTH      (CALIB_W),
      .RESET_VALUE(CALIB_RESET)
  ) u_calib (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (tok_commit[`MT_TP_CALIB-1]),
      .d       (shadow_gain),
      .q       (cfg_gain),
      .mismatch(active_mismatch[GROUP_CALIB])
  );

  // Cell selection
  mt_cfg_copy #(
      .WIDTH      (SELECT_W),
      .RESET_VALUE(SELECT_RESET)
  ) u_select (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (tok_commit[`MT_TP_SELECT-1]),
      .d       ({shadow_threshold, shadow_bc_n}),
      .q       ({cfg_threshold, cfg_select_bc_n}),
      .mismatch(active_mismatch[GROUP_SELECT])
  );

  // Convolution
  mt_cfg_copy #(
      .WIDTH      (CONV_W),
      .RESET_VALUE(CONV_RESET)
  ) u_conv (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (tok_commit[`MT_TP_CONV-1]),
      .d       ({topology_b, shadow_conv_weight, shadow_conv_shift}),
      .q       ({cfg_conv_topology, cfg_conv_weight, cfg_conv_shift}),
      .mismatch(active_mismatch[GROUP_CONV])
  );

  // Dense and quantizer
  mt_cfg_copy #(
      .WIDTH      (DENSE_W),
      .RESET_VALUE(DENSE_RESET)
  ) u_dense (
      .clk(clk),
      .rst_n(rst_n),
      .load(tok_commit[`MT_TP_DENSE-1]),
      .d({
        topology_b, shadow_dense_weight, shadow_dense_scale, shadow_dense_shift, shadow_latent_width
      }),
      .q({
        cfg_dense_topology, cfg_dense_weight, cfg_dense_scale, cfg_dense_shift, cfg_latent_width
      }),
      .mismatch(active_mismatch[GROUP_DENSE])
  );

  // Packer
  mt_cfg_copy #(
      .WIDTH      (PACK_W),
      .RESET_VALUE(PACK_RESET)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .load(tok_commit[`MT_TP_PACK-1]),
      .d({
        shadow_mode,
        shadow_latent_width,
        shadow_bc_n,
        shadow_out_links,
        shadow_train_count,
        shadow_header,
        shadow_idle_word,
        shadow_train_word,
        shadow_field_start,
        shadow_field_enable,
        shadow_payload_cap
      }),
      .q({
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
      .mismatch(active_mismatch[GROUP_PACK])
  );

  // Payload buffer
  mt_cfg_copy #(
      .WIDTH      (BUFFER_W),
      .RESET_VALUE(BUFFER_RESET)
  ) u_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (tok_commit[`MT_TP_BUFFER-1]),
      .d       ({shadow_mode, shadow_payload_cap, shadow_auto_max_cells}),
      .q       ({cfg_buf_mode, cfg_buf_payload_cap, cfg_buf_auto_max_cells}),
      .mismatch(active_mismatch[GROUP_BUFFER])
  );

  // Queue discard
  // The pack group loads at the same position as the buffer group, so in the load cycle its copy
  // still holds the table of the crossings before the target. We compare against that copy.
  wire threshold_before;
  wire threshold_after;
  wire table_changed;

  assign threshold_before = (cfg_buf_mode == `MT_MODE_THRESHOLD);
  assign threshold_after = (shadow_mode == `MT_MODE_THRESHOLD);
  assign table_changed = (shadow_payload_cap != cfg_payload_cap) |
      (shadow_field_start != cfg_field_start) | (shadow_field_enable != cfg_field_enable);
  assign buf_discard = tok_commit[`MT_TP_BUFFER-1] & threshold_before &
      (~threshold_after | table_changed);

endmodule
