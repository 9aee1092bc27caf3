// A table that mt_cfg_check passes places no two fields on one bit and every field inside the links
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_cfg_check_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [       `MT_OUT_LINKS_W-1:0] out_links,
    input logic [`MT_FIELDS*`MT_START_W-1:0] field_start,
    input logic [            `MT_FIELDS-1:0] field_enable,
    input logic [             `MT_CAP_W-1:0] payload_cap,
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
  localparam int TABLE_W = `MT_OUT_LINKS_W + FIELDS * START_W + FIELDS + `MT_CAP_W;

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

  assign table_now = {out_links, field_start, field_enable, payload_cap};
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

endmodule

bind mt_cfg_check mt_formal_cfg_check_checker u_mt_formal_cfg_check_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .out_links   (out_links),
    .field_start (field_start),
    .field_enable(field_enable),
    .payload_cap (payload_cap),
    .check_ok    (check_ok)
);
