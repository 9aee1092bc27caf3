// Every CHECK_STATUS bit of mt_cfg_check follows its rule of the packing table check, in every
// mode and with the frame CRC and upset report fields among the fields
`include "mt_defs.vh"

module cfg_check_harness #(
    parameter int MAX_LINKS = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [            `MT_MODE_W-1:0]     mode,
    input logic [              `MT_LW_W-1:0]     latent_width,
    input logic [            `MT_BC_N_W-1:0]     bc_n,
    input logic [       `MT_OUT_LINKS_W-1:0]     out_links,
    input logic [             `MT_RUN_W-1:0]     lock_n,
    input logic [            `MT_LOSS_W-1:0]     loss_n,
    input logic [`MT_FIELDS*`MT_START_W-1:0]     field_start,
    input logic [            `MT_FIELDS-1:0]     field_enable,
    input logic [             `MT_CAP_W-1:0]     payload_cap,
    input logic [         `MT_AUTO_MAX_W-1:0]     auto_max_cells,
    input logic [   `MT_PATTERN_LENGTH_W-1:0]     pattern_length
);

  localparam int FIELDS = `MT_FIELDS;
  localparam int START_W = `MT_START_W;
  // Room for a field starting at the last start position with the widest width
  localparam int MAP_W = 1024;
  localparam int SETTINGS_W = `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W +
      `MT_RUN_W + `MT_LOSS_W + FIELDS * START_W + FIELDS + `MT_CAP_W + `MT_AUTO_MAX_W +
      `MT_PATTERN_LENGTH_W;

  logic [`MT_CHECK_STATUS_W-1:0] check_status;
  logic                          check_ok;
  logic                          upset;

  mt_cfg_check #(
      .MAX_LINKS(MAX_LINKS)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .mode        (mode),
      .latent_width(latent_width),
      .bc_n        (bc_n),
      .out_links   (out_links),
      .lock_n      (lock_n),
      .loss_n      (loss_n),
      .field_start (field_start),
      .field_enable(field_enable),
      .payload_cap (payload_cap),
      .auto_max_cells(auto_max_cells),
      .pattern_length(pattern_length),
      .check_status(check_status),
      .check_ok    (check_ok),
      .upset       (upset)
  );

  // Field widths from the frame format
  logic [9:0] width [FIELDS];

  assign width[`MT_FIELD_HEADER] = 10'd8;
  assign width[`MT_FIELD_TAG] = 10'd12;
  assign width[`MT_FIELD_MODE] = 10'd3;
  assign width[`MT_FIELD_FLAGS] = 10'd4;
  assign width[`MT_FIELD_SUM] = 10'd8;
  assign width[`MT_FIELD_POINTER] = 10'd9;
  assign width[`MT_FIELD_PAYLOAD] = {1'b0, payload_cap};
  assign width[`MT_FIELD_CRC] = 10'd16;
  assign width[`MT_FIELD_REPORT] = 10'd4;

  // Bits each enabled field covers, and the bits of the enabled links
  logic [MAP_W-1:0] covered [FIELDS];
  logic [MAP_W-1:0] link_bits;

  for (genvar field = 0; field < FIELDS; field++) begin : g_map
    logic [MAP_W-1:0] ones;

    assign ones = ~({MAP_W{1'b1}} << width[field]);
    assign covered[field] = field_enable[field] ?
        ones << field_start[field*START_W+:START_W] : '0;
  end

  assign link_bits = ~({MAP_W{1'b1}} << (11'(out_links) * 11'd32));

  // Settings held from reset on, so the two check stages have settled after two cycles
  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_before;
  logic [           1:0] settled;
  logic                  started;

  assign settings = {
    mode,
    latent_width,
    bc_n,
    out_links,
    lock_n,
    loss_n,
    field_start,
    field_enable,
    payload_cap,
    auto_max_cells,
    pattern_length
  };

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    settings_before <= settings;
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 2'd2) begin
      settled <= settled + 1'b1;
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (settings == settings_before);
    end
  end

  // Rules written out per mode code. Every code names a mode, 6 and 7 the automatic ones.
  logic [10:0] payload_width;
  logic [10:0] longest_record;
  logic        latent_mode;
  logic        auto_mode;
  logic        setting_rule_broken;
  logic        payload_rule_broken;
  logic        overlap_rule_broken;
  logic        outside_rule_broken;
  logic        crc_rule_broken;

  always @(*) begin
    case (mode)
      3'd1: payload_width = 11'(payload_cap);
      3'd2: payload_width = 11'd13 * 11'(bc_n);
      3'd3: payload_width = 11'd120;
      3'd4: payload_width = 11'd336;
      default: payload_width = 11'd16 * 11'(latent_width);
    endcase
  end

  assign auto_mode = (mode == 3'd6) || (mode == 3'd7);
  assign latent_mode = (mode == 3'd0) || (mode == 3'd5) || auto_mode;
  assign longest_record = 11'd69 + 11'd7 * 11'(auto_max_cells);

  assign setting_rule_broken = latent_width < 4'd3 || latent_width > 4'd9 ||
      bc_n < 5'd1 || bc_n > 5'd16 || out_links < 4'd1 || out_links > 4'(MAX_LINKS) ||
      lock_n < 3'd1 || loss_n < 3'd2 || (auto_mode && auto_max_cells > 6'd48) ||
      pattern_length > 3'd4;
  assign payload_rule_broken = !field_enable[`MT_FIELD_PAYLOAD] ||
      (payload_width > 11'(payload_cap)) ||
      ((mode == 3'd1) && (!field_enable[`MT_FIELD_POINTER] || payload_cap < 9'd69)) ||
      (latent_mode && !field_enable[`MT_FIELD_MODE]) ||
      (auto_mode && (!field_enable[`MT_FIELD_FLAGS] || longest_record > 11'(payload_cap)));
  assign crc_rule_broken = field_enable[`MT_FIELD_CRC] &&
      field_start[`MT_FIELD_CRC*START_W+:START_W] % 9'd16 != 9'd0;

  // Overlap and link rules. Two fields share a bit when their ranges meet, which the solver
  // compares with the check far faster than the bit maps, and the maps still back a passed table.
  logic [10:0] field_end[FIELDS];

  for (genvar field = 0; field < FIELDS; field++) begin : g_end
    assign field_end[field] = 11'(field_start[field*START_W+:START_W]) + 11'(width[field]);
  end

  always @(*) begin
    overlap_rule_broken = 1'b0;
    outside_rule_broken = 1'b0;
    for (int first = 0; first < FIELDS; first++) begin
      if (field_enable[first] && field_end[first] > 11'(out_links) * 11'd32) begin
        outside_rule_broken = 1'b1;
      end
      for (int second = first + 1; second < FIELDS; second++) begin
        if (field_enable[first] && field_enable[second] && width[first] != '0 &&
            width[second] != '0 && 11'(field_start[first*START_W+:START_W]) < field_end[second] &&
            11'(field_start[second*START_W+:START_W]) < field_end[first]) begin
          overlap_rule_broken = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && settled == 2'd2) begin
      assert (!check_status[`MT_CHECK_MODE]);
      assert (check_status[`MT_CHECK_SETTING] == setting_rule_broken);
      assert (check_status[`MT_CHECK_PAYLOAD] == payload_rule_broken);
      assert (check_status[`MT_CHECK_OVERLAP] == overlap_rule_broken);
      assert (check_status[`MT_CHECK_OUTSIDE] == outside_rule_broken);
      assert (check_status[`MT_CHECK_CRC_START] == crc_rule_broken);
    end
  end

  // No shared bit, nothing past the enabled links
  always @(posedge clk) begin
    if (started && rst_n && settled == 2'd2 && check_ok) begin
      for (int first = 0; first < FIELDS; first++) begin
        assert ((covered[first] & ~link_bits) == '0);
        for (int second = first + 1; second < FIELDS; second++) begin
          assert ((covered[first] & covered[second]) == '0);
        end
      end
    end
  end

endmodule
