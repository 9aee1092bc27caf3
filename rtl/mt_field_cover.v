// Frame bits from start to start + width - 1 of one packing-table field
`include "mt_defs.vh"

module mt_field_cover #(
    parameter MAX_LINKS = 13
) (
    input  wire                            enable,
    input  wire [         `MT_START_W-1:0] start,
    input  wire [         `MT_START_W-1:0] width,
    output wire [MAX_LINKS*`MT_LINK_W-1:0] covered
);

  localparam LINK_W = `MT_LINK_W;
  localparam START_W = `MT_START_W;
  localparam END_W = START_W + 1;
  localparam BIT_INDEX_W = 5;
  localparam LINK_INDEX_W = END_W - BIT_INDEX_W;

  wire [       END_W-1:0] field_end;
  wire [LINK_INDEX_W-1:0] start_link;
  wire [ BIT_INDEX_W-1:0] start_bit;
  wire [LINK_INDEX_W-1:0] end_link;
  wire [ BIT_INDEX_W-1:0] end_bit;
  wire [   MAX_LINKS-1:0] link_at_start;
  wire [   MAX_LINKS-1:0] link_after_start;
  wire [   MAX_LINKS-1:0] link_at_end;
  wire [   MAX_LINKS-1:0] link_before_end;
  wire [      LINK_W-1:0] from_start_bit;
  wire [      LINK_W-1:0] before_end_bit;

  assign field_end = {1'b0, start} + {1'b0, width};
  assign start_link = {1'b0, start[START_W-1:BIT_INDEX_W]};
  assign start_bit = start[BIT_INDEX_W-1:0];
  assign end_link = field_end[END_W-1:BIT_INDEX_W];
  assign end_bit = field_end[BIT_INDEX_W-1:0];

  // We split each bound into a link and a bit within the link, so every frame bit needs
  // one AND-OR per bound instead of a full 10-bit compare.
  assign link_at_start = {{(MAX_LINKS - 1) {1'b0}}, 1'b1} << start_link;
  assign link_after_start = ({MAX_LINKS{1'b1}} << start_link) << 1;
  assign link_at_end = {{(MAX_LINKS - 1) {1'b0}}, 1'b1} << end_link;
  assign link_before_end = ~({MAX_LINKS{1'b1}} << end_link);
  assign from_start_bit = {LINK_W{1'b1}} << start_bit;
  assign before_end_bit = ~({LINK_W{1'b1}} << end_bit);

  genvar link;
  generate
    for (link = 0; link < MAX_LINKS; link = link + 1) begin : g_link
      wire [LINK_W-1:0] above_start;
      wire [LINK_W-1:0] below_end;

      assign above_start = {LINK_W{link_after_start[link]}} |
          ({LINK_W{link_at_start[link]}} & from_start_bit);
      assign below_end = {LINK_W{link_before_end[link]}} |
          ({LINK_W{link_at_end[link]}} & before_end_bit);
      assign covered[link*LINK_W+:LINK_W] = {LINK_W{enable}} & above_start & below_end;
    end
  endgenerate

endmodule
