// Frame CRC remainder, one fixed XOR tree per remainder bit
`include "mt_defs.vh"

module mt_crc_tree #(
    parameter MAX_LINKS = 13
) (
    input  wire [MAX_LINKS*`MT_LINK_W-1:0] frame,
    input  wire [     `MT_OUT_LINKS_W-1:0] out_links,
    output wire [           `MT_CRC_W-1:0] remainder
);

  localparam LINK_W = `MT_LINK_W;
  localparam FRAME_W = MAX_LINKS * LINK_W;
  localparam CRC_W = `MT_CRC_W;
  localparam OUT_LINKS_W = `MT_OUT_LINKS_W;
  localparam TERM_W = $clog2(CRC_W);
  localparam [CRC_W-1:0] POLY = `MT_CRC_POLY;
  localparam [CRC_W-1:0] INIT = `MT_CRC_INIT;

  function [CRC_W-1:0] times_x;
    input [CRC_W-1:0] value;
    begin
      times_x = {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? POLY : {CRC_W{1'b0}});
    end
  endfunction

  // Frame bits whose weight x^(b+16) mod G holds the term x^term. The weight of bit 0 is
  // x^16 mod G, which is the polynomial's own low part.
  function [FRAME_W-1:0] taps;
    input [TERM_W-1:0] term;
    integer b;
    reg [CRC_W-1:0] weight;
    begin
      weight = POLY;
      for (b = 0; b < FRAME_W; b = b + 1) begin
        taps[b] = weight[term];
        weight  = times_x(weight);
      end
    end
  endfunction

  // Initial value pushed through the message for every enabled link count, one link count per
  // entry from 1 up: 0xFFFF x^(32 OUT_LINKS) mod G
  function [MAX_LINKS*CRC_W-1:0] init_terms;
    input integer link_count;
    integer links;
    integer step;
    reg [CRC_W-1:0] value;
    begin
      value = INIT;
      for (links = 0; links < link_count; links = links + 1) begin
        for (step = 0; step < LINK_W; step = step + 1) begin
          value = times_x(value);
        end
        init_terms[links*CRC_W+:CRC_W] = value;
      end
    end
  endfunction

  localparam [MAX_LINKS*CRC_W-1:0] INIT_TERMS = init_terms(MAX_LINKS);

  // Initial value term of the enabled link count
  reg     [CRC_W-1:0] seed;
  integer             entry;

  always @(*) begin
    seed = {CRC_W{1'b0}};
    for (entry = 0; entry < MAX_LINKS; entry = entry + 1) begin
      if (out_links == entry[OUT_LINKS_W-1:0] + 1'b1) begin
        seed = INIT_TERMS[entry*CRC_W+:CRC_W];
      end
    end
  end

  // Remainder trees
  genvar term;
  generate
    for (term = 0; term < CRC_W; term = term + 1) begin : g_term
      localparam [TERM_W-1:0] TERM_CODE = term;
      localparam [FRAME_W-1:0] TAPS = taps(TERM_CODE);

      assign remainder[term] = ^(frame & TAPS) ^ seed[term];
    end
  endgenerate

endmodule
