// Turns the 48 energies into 8-bit fractions of the module sum S. From position 19 we resolve S,
// find its leading one p, normalize S and run the reciprocal R = floor(2^(p+12) / S), and at
// position 23 we cut the energies to 12 bits before the next crossing replaces them. Twelve
// multipliers take four groups of cells at positions 32 to 35, and the fractions move to the output
// bank at position 36. A zero sum forces R to zero, which makes every fraction zero.

`include "mt_defs.vh"

module mt_normalizer (
    input  wire                              clk,
    /* verilator lint_off UNUSEDSIGNAL */  // datapath only, nothing to reset
    input  wire                              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 19 to 57 are used
    input  wire [                   `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`MT_CELLS*`MT_ENERGY_W-1:0] energy,
    input  wire [             `MT_SUM_W-1:0] sum_save,
    input  wire [             `MT_SUM_W-1:0] sum_carry,
    output wire [  `MT_CELLS*`MT_FRAC_W-1:0] fraction,
    output wire [             `MT_SUM_W-1:0] module_sum,
    output wire                              zero_sum
);

  localparam CELLS = `MT_CELLS;
  localparam ENERGY_W = `MT_ENERGY_W;
  localparam SUM_W = `MT_SUM_W;
  localparam CUT_W = `MT_CUT_W;
  localparam RECIP_W = `MT_RECIP_W;
  localparam FRAC_W = `MT_FRAC_W;
  localparam LEAD_W = 5;
  localparam SHIFT_W = 4;
  localparam PROD_W = CUT_W + RECIP_W;
  localparam [LEAD_W-1:0] TOP_BIT = SUM_W - 1;
  localparam [LEAD_W-1:0] CUT_TOP = CUT_W - 1;
  localparam [SHIFT_W-1:0] FRAC_EXTRA = `MT_RECIP_FRAC - FRAC_W;
  localparam [SHIFT_W-1:0] FULL_SHIFT = CUT_TOP[SHIFT_W-1:0] + FRAC_EXTRA;
  localparam ROUND_W = FULL_SHIFT;

  localparam MULTS = 12;
  localparam GROUPS = CELLS / MULTS;
  localparam GROUP_CUT_W = MULTS * CUT_W;
  localparam GROUP_FRAC_W = MULTS * FRAC_W;
  localparam DIGITS = (RECIP_W - 1) / 2;

  localparam POS_SUM = `MT_TP_ENERGY;
  localparam POS_LEAD = POS_SUM + 1;
  localparam POS_NORM = POS_LEAD + 1;
  localparam POS_RECIP_LOAD = POS_NORM + 1;
  localparam POS_CUT = POS_RECIP_LOAD + 1;
  localparam POS_RECIP_HOLD = POS_RECIP_LOAD + DIGITS + 1;
  localparam POS_FRAC_HOLD = `MT_TP_FRAC - 1;
  localparam POS_ISSUE = POS_FRAC_HOLD - GROUPS;
  localparam SUM_HOPS = 3;
  localparam HOP_W = SUM_W + 1;
  localparam POS_SUM_HOP = `MT_TP_PACK - 1 - (SUM_HOPS - 1) * `MT_SLOT_CYCLES;

  // Module sum, carry-propagate
  //
  // The stages up to position 21 load every cycle. Their inputs hold from position 19 to 31, so each
  // stage keeps its result long enough for the reciprocal load at 22, the cut at 23 and the first
  // module sum hop at 31.
  reg [SUM_W-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= sum_save + sum_carry;
  end

  // Zero test and leading one
  reg     [LEAD_W-1:0] lead_next;
  reg     [LEAD_W-1:0] lead_reg;
  reg                  zero_reg;
  integer              bit_index;

  always @(*) begin
    lead_next = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (sum_reg[bit_index]) begin
        lead_next = bit_index[LEAD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    lead_reg <= lead_next;
    zero_reg <= ~|sum_reg;
  end

  // Normalization, cut and fraction shifts
  wire [ LEAD_W-1:0] norm_shift;
  reg  [  SUM_W-1:0] norm_reg;
  reg  [SHIFT_W-1:0] cut_shift_reg;
  reg  [SHIFT_W-1:0] frac_shift_reg;

  assign norm_shift = TOP_BIT - lead_reg;

  always @(posedge clk) begin
    norm_reg <= sum_reg << norm_shift;
    if (lead_reg > CUT_TOP) begin
      cut_shift_reg  <= lead_reg[SHIFT_W-1:0] - CUT_TOP[SHIFT_W-1:0];
      frac_shift_reg <= FULL_SHIFT;
    end else begin
      cut_shift_reg  <= {SHIFT_W{1'b0}};
      frac_shift_reg <= lead_reg[SHIFT_W-1:0] + FRAC_EXTRA;
    end
  end

  // Reciprocal
  wire [RECIP_W-1:0] quotient;

  mt_reciprocal u_reciprocal (
      .clk(clk),
      .load(tok_valid[POS_RECIP_LOAD]),
      .step(|tok_valid[POS_RECIP_LOAD+DIGITS:POS_RECIP_LOAD+1]),
      .divisor(norm_reg),
      .quotient(quotient)
  );

  // Cut energies
  reg [CELLS*CUT_W-1:0] cut_reg;

  genvar cut_cell;
  generate
    for (cut_cell = 0; cut_cell < CELLS; cut_cell = cut_cell + 1) begin : g_cut
      /* verilator lint_off UNUSEDSIGNAL */  // E_i <= S keeps the cut below 2^12
      wire [ENERGY_W-1:0] shifted;
      /* verilator lint_on UNUSEDSIGNAL */

      assign shifted = energy[cut_cell*ENERGY_W+:ENERGY_W] >> cut_shift_reg;

      always @(posedge clk) begin
        if (tok_valid[POS_CUT]) begin
          cut_reg[cut_cell*CUT_W+:CUT_W] <= shifted[CUT_W-1:0];
        end
      end
    end
  endgenerate

  // Crossing factors for the multipliers
  reg [RECIP_W-1:0] recip_reg;
  reg [ROUND_W-1:0] round_reg;
  reg [SHIFT_W-1:0] scale_shift_reg;

  always @(posedge clk) begin
    if (tok_valid[POS_RECIP_HOLD]) begin
      recip_reg <= zero_reg ? {RECIP_W{1'b0}} : quotient;
      round_reg <= {{(ROUND_W - 1) {1'b0}}, 1'b1} << (frac_shift_reg - 1'b1);
      scale_shift_reg <= frac_shift_reg;
    end
  end

  // Group select
  reg     [GROUP_CUT_W-1:0] issue_cut;
  integer                   group;

  always @(*) begin
    issue_cut = {GROUP_CUT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      issue_cut = issue_cut |
          ({GROUP_CUT_W{tok_valid[POS_ISSUE+group]}} & cut_reg[group*GROUP_CUT_W+:GROUP_CUT_W]);
    end
  end

  // Fraction multipliers
  wire [GROUP_FRAC_W-1:0] group_frac;

  genvar mult;
  generate
    for (mult = 0; mult < MULTS; mult = mult + 1) begin : g_mult
      wire [PROD_W-1:0] scaled;
      reg  [PROD_W-1:0] product_reg;

      always @(posedge clk) begin
        product_reg <= {{RECIP_W{1'b0}}, issue_cut[mult*CUT_W+:CUT_W]} *
            {{CUT_W{1'b0}}, recip_reg} + {{(PROD_W - ROUND_W) {1'b0}}, round_reg};
      end

      // Round shift and saturation
      assign scaled = product_reg >> scale_shift_reg;
      assign group_frac[mult*FRAC_W+:FRAC_W] =
          (|scaled[PROD_W-1:FRAC_W]) ? {FRAC_W{1'b1}} : scaled[FRAC_W-1:0];
    end
  endgenerate

  // Collection of the early groups
  reg     [(GROUPS-1)*GROUP_FRAC_W-1:0] collect_reg;
  integer                               slot;

  always @(posedge clk) begin
    for (slot = 0; slot < GROUPS - 1; slot = slot + 1) begin
      if (tok_valid[POS_ISSUE+1+slot]) begin
        collect_reg[slot*GROUP_FRAC_W+:GROUP_FRAC_W] <= group_frac;
      end
    end
  end

  // Output bank, the last group straight from its multipliers
  reg [CELLS*FRAC_W-1:0] fraction_reg;

  always @(posedge clk) begin
    if (tok_valid[POS_FRAC_HOLD]) begin
      fraction_reg <= {group_frac, collect_reg};
    end
  end

  assign fraction = fraction_reg;

  // Module sum and zero flag, re-registered one slot apart up to the packer
  reg     [SUM_HOPS*HOP_W-1:0] sum_hop_reg;
  integer                      hop;

  always @(posedge clk) begin
    if (tok_valid[POS_SUM_HOP]) begin
      sum_hop_reg[0+:HOP_W] <= {zero_reg, sum_reg};
    end
    for (hop = 1; hop < SUM_HOPS; hop = hop + 1) begin
      if (tok_valid[POS_SUM_HOP+hop*`MT_SLOT_CYCLES]) begin
        sum_hop_reg[hop*HOP_W+:HOP_W] <= sum_hop_reg[(hop-1)*HOP_W+:HOP_W];
      end
    end
  end

  assign module_sum = sum_hop_reg[(SUM_HOPS-1)*HOP_W+:SUM_W];
  assign zero_sum   = sum_hop_reg[SUM_HOPS*HOP_W-1];

endmodule
