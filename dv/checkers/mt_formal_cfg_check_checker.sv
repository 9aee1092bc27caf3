// Every CHECK_STATUS bit follows its rule of the packing table check, and a table that
// mt_cfg_check passes places no two fields on one bit and every field inside the links, the twins
// of its proof
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_cfg_check_checker #(
    parameter int MAX_LINKS = 13
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `MT_MODE_W-1:0] mode,
    input logic [              `MT_LW_W-1:0] latent_width,
    input logic [            `MT_BC_N_W-1:0] bc_n,
    input logic [       `MT_OUT_LINKS_W-1:0] out_links,
    input logic [             `MT_RUN_W-1:0] lock_n,
    input logic [            `MT_LOSS_W-1:0] loss_n,
    input logic [`MT_FIELDS*`MT_START_W-1:0] field_start,
    input logic [            `MT_FIELDS-1:0] field_enable,
    input logic [             `MT_CAP_W-1:0] payload_cap,
    input logic [         `MT_AUTO_MAX_W-1:0] auto_max_cells,
    input logic [   `MT_PATTERN_LENGTH_W-1:0] pattern_length,
    input logic [    `MT_CHECK_STATUS_W-1:0] check_status,
    input logic                              check_ok
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int FIELDS = `MT_FIELDS;
  localparam int START_W = `MT_START_W;
  localparam int MAP_W = 1024;
  localparam int TABLE_W = `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W + `MT_RUN_W +
      `MT_LOSS_W + FIELDS * START_W + FIELDS + `MT_CAP_W + `MT_AUTO_MAX_W +
      `MT_PATTERN_LENGTH_W;
  // A testbench may build with fewer modes, and codes from MT_MODES up are never provided
  localparam logic [7:0] MODES_PROVIDED = 8'(`MT_MODES_PROVIDED) & ~(8'hFF << `MT_MODES);

  // Bits each enabled field covers
  logic [      9:0] width     [FIELDS];
  logic [MAP_W-1:0] covered   [FIELDS];
  logic [MAP_W-1:0] link_bits;
  logic             overlap;
  logic             outside;

  assign width[`MT_FIELD_HEADER] = 10'd8;
  assign width[`MT_FIELD_TAG] = 10'd12;
  assign width[`MT_FIELD_MODE] = 10'd3;
  assign width[`MT_FIELD_FLAGS] = 10'd4;
  assign width[`MT_FIELD_SUM] = 10'd8;
  assign width[`MT_FIELD_POINTER] = 10'd9;
  assign width[`MT_FIELD_PAYLOAD] = {1'b0, payload_cap};
  assign width[`MT_FIELD_CRC] = 10'd16;
  assign width[`MT_FIELD_REPORT] = 10'd4;

  always_comb begin
    overlap   = 1'b0;
    outside   = 1'b0;
    link_bits = ~({MAP_W{1'b1}} << (11'(out_links) * 11'd32));
    for (int field = 0; field < FIELDS; field++) begin
      covered[field] = field_enable[field] ?
          ~({MAP_W{1'b1}} << width[field]) << field_start[field*START_W+:START_W] : '0;
      outside |= (covered[field] & ~link_bits) != '0;
    end
    for (int first = 0; first < FIELDS; first++) begin
      for (int second = first + 1; second < FIELDS; second++) begin
        overlap |= (covered[first] & covered[second]) != '0;
      end
    end
  end

  // The check runs two cycles behind the table, so we wait for three steady cycles
  logic [TABLE_W-1:0] table_now;
  logic [TABLE_W-1:0] table_before;
  logic [        1:0] settled;
  logic               steady;

  assign table_now = {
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
  assign steady = settled == 2'd3 && table_now == table_before;

  always_ff @(posedge clk) begin
    table_before <= table_now;
    if (!rst_n || table_now != table_before) begin
      settled <= '0;
    end else if (settled != 2'd3) begin
      settled <= settled + 1'b1;
    end
  end

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_passed_table_no_overlap, clk,
                 !rst_n || !reset_seen, steady && check_ok)
  a_passed_table_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) steady && check_ok |-> !overlap)
  else $error("table passed the check with two fields on one bit");

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_passed_table_inside_links, clk,
                 !rst_n || !reset_seen, steady && check_ok)
  a_passed_table_inside_links :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) steady && check_ok |-> !outside)
  else $error("table passed the check with a field past the enabled links");

  // Rules per mode code, from the Packing table check section
  int   payload_width;
  logic auto_mode;
  logic latent_mode;
  logic setting_broken;
  logic payload_broken;
  logic overlap_broken;
  logic outside_broken;
  logic crc_broken;
  int   field_end      [FIELDS];

  always_comb begin
    case (mode)
      3'd1: payload_width = int'(payload_cap);
      3'd2: payload_width = 13 * int'(bc_n);
      3'd3: payload_width = 120;
      3'd4: payload_width = 336;
      default: payload_width = 16 * int'(latent_width);
    endcase
    auto_mode = mode == 3'd6 || mode == 3'd7;
    latent_mode = mode == 3'd0 || mode == 3'd5 || auto_mode;
    setting_broken = latent_width < 3 || latent_width > 9 || bc_n < 1 || bc_n > 16 ||
        out_links < 1 || int'(out_links) > MAX_LINKS || lock_n < 1 || loss_n < 2 ||
        (auto_mode && auto_max_cells > 48) || pattern_length > 4;
    payload_broken = !field_enable[`MT_FIELD_PAYLOAD] || payload_width > int'(payload_cap) ||
        (mode == 3'd1 && (!field_enable[`MT_FIELD_POINTER] || payload_cap < 69)) ||
        (latent_mode && !field_enable[`MT_FIELD_MODE]) ||
        (auto_mode && (!field_enable[`MT_FIELD_FLAGS] ||
                       69 + 7 * int'(auto_max_cells) > int'(payload_cap)));
    crc_broken = field_enable[`MT_FIELD_CRC] && field_start[`MT_FIELD_CRC*START_W+:START_W] % 16 != 0;
    overlap_broken = 1'b0;
    outside_broken = 1'b0;
    for (int first = 0; first < FIELDS; first++) begin
      field_end[first] = int'(field_start[first*START_W+:START_W]) + int'(width[first]);
      outside_broken |= field_enable[first] && field_end[first] > 32 * int'(out_links);
    end
    for (int first = 0; first < FIELDS; first++) begin
      for (int second = first + 1; second < FIELDS; second++) begin
        overlap_broken |= field_enable[first] && field_enable[second] && width[first] != 0 &&
            width[second] != 0 && int'(field_start[first*START_W+:START_W]) < field_end[second] &&
            int'(field_start[second*START_W+:START_W]) < field_end[first];
      end
    end
  end

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_check_mode_bit, clk, !rst_n || !reset_seen, steady)
  a_check_mode_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      steady |-> check_status[`MT_CHECK_MODE] == !MODES_PROVIDED[mode])
  else $error("mode bit %0d for mode %0d", $sampled(check_status[`MT_CHECK_MODE]), $sampled(mode));

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_check_setting_bit, clk, !rst_n || !reset_seen,
                 steady && setting_broken)
  a_check_setting_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      steady |-> check_status[`MT_CHECK_SETTING] == setting_broken)
  else $error("setting bit %0d where the rules give %0d", $sampled(check_status[`MT_CHECK_SETTING]),
              $sampled(setting_broken));

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_check_payload_bit, clk, !rst_n || !reset_seen,
                 steady && payload_broken)
  a_check_payload_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      steady |-> check_status[`MT_CHECK_PAYLOAD] == payload_broken)
  else $error("payload bit %0d where the rules give %0d for mode %0d",
              $sampled(check_status[`MT_CHECK_PAYLOAD]), $sampled(payload_broken), $sampled(mode));

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_check_overlap_bit, clk, !rst_n || !reset_seen,
                 steady && overlap_broken)
  a_check_overlap_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      steady |-> check_status[`MT_CHECK_OVERLAP] == overlap_broken)
  else $error("overlap bit %0d where the rules give %0d", $sampled(check_status[`MT_CHECK_OVERLAP]),
              $sampled(overlap_broken));

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_check_outside_bit, clk, !rst_n || !reset_seen,
                 steady && outside_broken)
  a_check_outside_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      steady |-> check_status[`MT_CHECK_OUTSIDE] == outside_broken)
  else $error("outside bit %0d where the rules give %0d", $sampled(check_status[`MT_CHECK_OUTSIDE]),
              $sampled(outside_broken));

  `MT_ANTECEDENT(mt_formal_cfg_check_checker, a_check_crc_start_bit, clk, !rst_n || !reset_seen,
                 steady && crc_broken)
  a_check_crc_start_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      steady |-> check_status[`MT_CHECK_CRC_START] == crc_broken)
  else $error("CRC start bit %0d for a CRC field at bit %0d (enable %0d)",
              $sampled(check_status[`MT_CHECK_CRC_START]),
              $sampled(field_start[`MT_FIELD_CRC*START_W+:START_W]), $sampled(field_enable[`MT_FIELD_CRC]));

endmodule

bind mt_cfg_check mt_formal_cfg_check_checker #(
    .MAX_LINKS(MAX_LINKS)
) u_mt_formal_cfg_check_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (mode),
    .latent_width  (latent_width),
    .bc_n          (bc_n),
    .out_links     (out_links),
    .lock_n        (lock_n),
    .loss_n        (loss_n),
    .field_start   (field_start),
    .field_enable  (field_enable),
    .payload_cap   (payload_cap),
    .auto_max_cells(auto_max_cells),
    .pattern_length(pattern_length),
    .check_status  (check_status),
    .check_ok      (check_ok)
);
