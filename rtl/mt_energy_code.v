// Floating energy code of the charge-code format, with an exponent of EXP_W bits
`include "mt_defs.vh"

module mt_energy_code #(
    parameter VALUE_W = 19,
    parameter EXP_W   = 4
) (
    input  wire [         VALUE_W-1:0] value,
    output reg  [EXP_W+`MT_MANT_W-1:0] code
);

  localparam MANT_W = `MT_MANT_W;
  localparam CODE_W = EXP_W + MANT_W;
  localparam MAX_EXP = (1 << EXP_W) - 1;

  // A leading one at position b gives exponent b - 2, so b = MAX_EXP + 2 is the last that fits
  localparam FIT_LEAD = MAX_EXP + MANT_W - 1;
  localparam TOP_LEAD = FIT_LEAD < VALUE_W - 1 ? FIT_LEAD : VALUE_W - 1;
  localparam TERMS = TOP_LEAD - MANT_W + 1;

  wire    [TERMS*CODE_W-1:0] lead_term;
  wire                       below_eight;
  wire                       saturate;
  integer                    term;

  assign below_eight = ~|value[VALUE_W-1:MANT_W];

  // One term per leading-one position
  genvar position;
  generate
    for (position = MANT_W; position <= TOP_LEAD; position = position + 1) begin : g_lead
      localparam integer EXPONENT_VALUE = position - (MANT_W - 1);
      localparam [EXP_W-1:0] EXPONENT = EXPONENT_VALUE[EXP_W-1:0];
      wire lead;

      if (position == TOP_LEAD) begin : g_top
        assign lead = value[position];
      end else begin : g_below_top
        assign lead = value[position] & ~|value[TOP_LEAD:position+1];
      end
      assign lead_term[(position-MANT_W)*CODE_W+:CODE_W] =
          {CODE_W{lead}} & {EXPONENT, value[position-1-:MANT_W]};
    end

    if (TOP_LEAD < VALUE_W - 1) begin : g_saturate
      assign saturate = |value[VALUE_W-1:TOP_LEAD+1];
    end else begin : g_no_saturate
      assign saturate = 1'b0;
    end
  endgenerate

  always @(*) begin
    code = {CODE_W{1'b0}};
    code[MANT_W-1:0] = value[MANT_W-1:0] & {MANT_W{below_eight}};
    for (term = 0; term < TERMS; term = term + 1) begin
      code = code | lead_term[term*CODE_W+:CODE_W];
    end
    code = code | {CODE_W{saturate}};
  end

endmodule
