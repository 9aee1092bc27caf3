// Best-choice sorter. The rank of a cell is the number of cells that beat it, by higher energy or
// by equal energy and a lower address, so the 48 ranks are a permutation of 0 to 47. We issue four
// cells a cycle from position 19, compare each against all 48 energies, and count the wins into a
// rank bank by position 32. At position 33 every rank below 16 picks its cell by a one-hot match.
`include "mt_defs.vh"

module mt_best_choice (
    input  wire                                  clk,
    /* verilator lint_off UNUSEDSIGNAL */  // datapath only, nothing to reset
    input  wire                                  rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only positions 19 to 57 are used
    input  wire [                       `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `MT_CELLS*`MT_ENERGY_W-1:0] energy,
    output wire [`MT_BC_N_MAX*`MT_BC_PAIR_W-1:0] bc_payload
);

  localparam CELLS = `MT_CELLS;
  localparam ENERGY_W = `MT_ENERGY_W;
  localparam LANES = 4;
  localparam ISSUES = CELLS / LANES;
  localparam RANK_W = `MT_ADDR_W;
  localparam ECODE_W = `MT_ECODE_W;
  localparam EXP_W = `MT_EXP_W;
  localparam PAIRS = `MT_BC_N_MAX;
  localparam PAIR_W = `MT_BC_PAIR_W;
  localparam PAYLOAD_W = PAIRS * PAIR_W;
  localparam SLOT = `MT_SLOT_CYCLES;

  localparam LANE_ENERGY_W = LANES * ENERGY_W;
  localparam LANE_RANK_W = LANES * RANK_W;
  localparam LANE_CODE_W = LANES * ECODE_W;

  // Token positions
  localparam ISSUE_POS = `MT_TP_ENERGY;
  localparam COMPARE_POS = ISSUE_POS + 1;
  localparam COUNT_POS = ISSUE_POS + 2;
  localparam SELECT_POS = `MT_TP_BC_SELECT;
  localparam OUT_POS = `MT_TP_SEL_PAYLOAD - 1;
  localparam HOLD_POS = OUT_POS - SLOT;

  // Issue select, four cells a cycle
  reg     [LANE_ENERGY_W-1:0] issue_next;
  reg     [LANE_ENERGY_W-1:0] issue_energy_reg;
  integer                     group;

  always @(*) begin
    issue_next = {LANE_ENERGY_W{1'b0}};
    for (group = 0; group < ISSUES; group = group + 1) begin
      issue_next = issue_next | ({LANE_ENERGY_W{tok_valid[ISSUE_POS+group]}} &
                                 energy[group*LANE_ENERGY_W+:LANE_ENERGY_W]);
    end
  end

  always @(posedge clk) begin
    if (|tok_valid[ISSUE_POS+ISSUES-1:ISSUE_POS]) begin
      issue_energy_reg <= issue_next;
    end
  end

  // Compare against all cells
  //
  // A cell j beats issued cell i when {E_j, j < i} > {E_i, 0}. This folds the address tie-break
  // into one compare, and a cell never beats itself. Whether j < i depends on the group in
  // flight, so that bit comes from the token line.
  wire [LANES*CELLS-1:0] beats_next;
  reg  [LANES*CELLS-1:0] beats_reg;
  wire [LANE_CODE_W-1:0] issue_code;
  reg  [LANE_CODE_W-1:0] issue_code_reg;

  genvar lane;
  genvar j;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_compare_lane
      wire [ENERGY_W-1:0] issued;

      assign issued = issue_energy_reg[lane*ENERGY_W+:ENERGY_W];

      for (j = 0; j < CELLS; j = j + 1) begin : g_cell
        // Groups whose cell in this lane has a higher address than this cell
        localparam FIRST_LATER = (j < lane) ? 0 : (j - lane) / LANES + 1;
        wire lower;

        if (FIRST_LATER < ISSUES) begin : g_lower
          assign lower = |tok_valid[COMPARE_POS+ISSUES-1:COMPARE_POS+FIRST_LATER];
        end else begin : g_never_lower
          assign lower = 1'b0;
        end
        assign beats_next[lane*CELLS+j] = {energy[j*ENERGY_W+:ENERGY_W], lower} > {issued, 1'b0};
      end

      mt_energy_code #(
          .VALUE_W(ENERGY_W),
          .EXP_W  (EXP_W)
      ) u_code (
          .value(issued),
          .code (issue_code[lane*ECODE_W+:ECODE_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (|tok_valid[COMPARE_POS+ISSUES-1:COMPARE_POS]) begin
      beats_reg      <= beats_next;
      issue_code_reg <= issue_code;
    end
  end

  // Count the wins into ranks
  wire [LANE_RANK_W-1:0] issue_rank;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_count_lane
      wire [CELLS*RANK_W-1:0] rows;
      wire [      RANK_W-1:0] count_save;
      wire [      RANK_W-1:0] count_carry;

      for (j = 0; j < CELLS; j = j + 1) begin : g_row
        assign rows[j*RANK_W+:RANK_W] = {{(RANK_W - 1) {1'b0}}, beats_reg[lane*CELLS+j]};
      end

      mt_csa_tree #(
          .ROWS (CELLS),
          .WIDTH(RANK_W)
      ) u_count (
          .rows     (rows),
          .sum_save (count_save),
          .sum_carry(count_carry)
      );

      assign issue_rank[lane*RANK_W+:RANK_W] = count_save + count_carry;
    end
  endgenerate

  // Rank and code banks, one slot per issue group
  wire [ CELLS*RANK_W-1:0] rank_bank;
  wire [CELLS*ECODE_W-1:0] code_bank;

  genvar slot;
  generate
    for (slot = 0; slot < ISSUES; slot = slot + 1) begin : g_slot
      reg [LANE_RANK_W-1:0] rank_reg;
      reg [LANE_CODE_W-1:0] code_reg;

      always @(posedge clk) begin
        if (tok_valid[COUNT_POS+slot]) begin
          rank_reg <= issue_rank;
          code_reg <= issue_code_reg;
        end
      end

      assign rank_bank[slot*LANE_RANK_W+:LANE_RANK_W] = rank_reg;
      assign code_bank[slot*LANE_CODE_W+:LANE_CODE_W] = code_reg;
    end
  endgenerate

  // Select the cell of each rank
  //
  // The bank is complete from position 33 and its first slot is rewritten at the end of 34 at the
  // earliest, so the select must sit at 33 or 34.
  wire [PAYLOAD_W-1:0] select_next;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam [RANK_W-1:0] RANK = pair;
      wire    [CELLS*PAIR_W-1:0] candidate;
      reg     [      PAIR_W-1:0] chosen;
      integer                    index;

      for (j = 0; j < CELLS; j = j + 1) begin : g_candidate
        localparam [RANK_W-1:0] ADDRESS = j;
        wire hit;

        assign hit = rank_bank[j*RANK_W+:RANK_W] == RANK;
        assign candidate[j*PAIR_W+:PAIR_W] =
            {PAIR_W{hit}} & {code_bank[j*ECODE_W+:ECODE_W], ADDRESS};
      end

      always @(*) begin
        chosen = {PAIR_W{1'b0}};
        for (index = 0; index < CELLS; index = index + 1) begin
          chosen = chosen | candidate[index*PAIR_W+:PAIR_W];
        end
      end

      assign select_next[pair*PAIR_W+:PAIR_W] = chosen;
    end
  endgenerate

  // Select, hold and output registers, 13 positions apart at most
  reg [PAYLOAD_W-1:0] select_reg;
  reg [PAYLOAD_W-1:0] hold_reg;
  reg [PAYLOAD_W-1:0] payload_reg;

  always @(posedge clk) begin
    if (tok_valid[SELECT_POS]) begin
      select_reg <= select_next;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[HOLD_POS]) begin
      hold_reg <= select_reg;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[OUT_POS]) begin
      payload_reg <= hold_reg;
    end
  end

  assign bc_payload = payload_reg;

endmodule
