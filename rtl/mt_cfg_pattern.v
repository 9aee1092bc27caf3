// Active copy of the pattern group and the restart of the links that the commit moves to another
// stream. The group loads with the commit token at position 0, so the generator and the capture
// select see the new copy from cycle 1 of the target token. pattern_copy and pattern_restart are
// registered with it: restart compares the shadow with the old copy in the load cycle.
`include "mt_defs.vh"

module mt_cfg_pattern (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            load,
    input  wire [        `MT_IN_LINKS-1:0] shadow_pattern_source,
    input  wire [`MT_PATTERN_LENGTH_W-1:0] shadow_pattern_length,
    input  wire [  `MT_PATTERN_SLIP_W-1:0] shadow_pattern_slip,
    input  wire                            shadow_pattern_header,
    input  wire [    `MT_TAG_OFFSET_W-1:0] shadow_tag_offset,
    output wire [        `MT_IN_LINKS-1:0] cfg_pattern_source,
    output wire [`MT_PATTERN_LENGTH_W-1:0] cfg_pattern_length,
    output wire [  `MT_PATTERN_SLIP_W-1:0] cfg_pattern_slip,
    output wire                            cfg_pattern_header,
    output wire [    `MT_TAG_OFFSET_W-1:0] cfg_pattern_tag_offset,
    output wire                            pattern_copy,
    output wire [        `MT_IN_LINKS-1:0] pattern_restart,
    output wire                            mismatch,
    output wire                            upset
);

  localparam LINKS = `MT_IN_LINKS;
  localparam GROUP_W = LINKS + `MT_PATTERN_LENGTH_W + `MT_PATTERN_SLIP_W + 1 + `MT_TAG_OFFSET_W;
  localparam [GROUP_W-1:0] GROUP_RESET = {
    `MT_RST_PATTERN_SOURCE,
    `MT_RST_PATTERN_LENGTH,
    `MT_RST_PATTERN_SLIP,
    `MT_RST_PATTERN_HEADER,
    `MT_RST_TAG_OFFSET
  };

  // Pattern group
  mt_cfg_copy #(
      .WIDTH      (GROUP_W),
      .RESET_VALUE(GROUP_RESET)
  ) u_group (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .d({
        shadow_pattern_source,
        shadow_pattern_length,
        shadow_pattern_slip,
        shadow_pattern_header,
        shadow_tag_offset
      }),
      .q({
        cfg_pattern_source,
        cfg_pattern_length,
        cfg_pattern_slip,
        cfg_pattern_header,
        cfg_pattern_tag_offset
      }),
      .mismatch(mismatch)
  );

  // Links to restart
  wire [LINKS-1:0] restart_next;
  wire             slip_changed;

  assign slip_changed = (shadow_pattern_slip != cfg_pattern_slip);
  assign restart_next = (shadow_pattern_source ^ cfg_pattern_source) |
      (shadow_pattern_source & {LINKS{slip_changed}});

  mt_tmr_reg #(
      .WIDTH(1 + LINKS)
  ) u_copy (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({load, restart_next & {LINKS{load}}}),
      .q       ({pattern_copy, pattern_restart}),
      .mismatch(upset)
  );

endmodule
