// Super-trigger-cell sums and the raw repeater path. At position 30 each 2x2 group is compressed
// to carry-save form while its four cells are compared pairwise, at 31 the sum is resolved and
// the position of the largest cell encoded, and at 44 the sum becomes its 8-bit code. The
// repeater carries the aligner's 48 codes down registers 13 positions apart.
`include "mt_defs.vh"

module mt_stc_repeater (
    input  wire                              clk,
    /* verilator lint_off UNUSEDSIGNAL */  // datapath only, nothing to reset
    input  wire                              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the positions of the two paths are used
    input  wire [                   `MT_L:0] tok_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `MT_CELLS*`MT_CODE_W-1:0] cell_code,
    input  wire [`MT_CELLS*`MT_ENERGY_W-1:0] energy,
    output wire [     `MT_STC_PAYLOAD_W-1:0] stc_payload,
    output wire [     `MT_RAW_PAYLOAD_W-1:0] raw_payload
);

  localparam ENERGY_W = `MT_ENERGY_W;
  localparam GROUPS = `MT_STCS;
  localparam MEMBERS = 4;
  localparam SUM_W = `MT_STC_SUM_W;
  localparam POS_W = `MT_STC_POS_W;
  localparam SCODE_W = `MT_SCODE_W;
  localparam FIELD_W = `MT_STC_FIELD_W;
  localparam STC_W = `MT_STC_PAYLOAD_W;
  localparam RAW_W = `MT_RAW_PAYLOAD_W;
  localparam PLANE_DIM = `MT_PLANE_DIM;
  localparam PLANE_CELLS = PLANE_DIM * PLANE_DIM;
  localparam GROUPS_PER_PLANE = GROUPS / `MT_PLANES;
  localparam SLOT = `MT_SLOT_CYCLES;

  // Pairwise compares of the four members: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  localparam PAIRS = 6;

  // Token positions
  localparam COMPRESS_POS = `MT_TP_STC_COMPRESS;
  localparam ADD_POS = COMPRESS_POS + 1;
  localparam OUT_POS = `MT_TP_SEL_PAYLOAD - 1;
  localparam CODE_POS = OUT_POS - SLOT;
  localparam REPEAT_FIRST_POS = `MT_TP_REPEAT;
  localparam REPEAT_STAGES = (OUT_POS - REPEAT_FIRST_POS) / SLOT + 1;

  wire [STC_W-1:0] field_next;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam PLANE = group / GROUPS_PER_PLANE;
      localparam QUADRANT = group % GROUPS_PER_PLANE;
      localparam FIRST_CELL = PLANE * PLANE_CELLS + 2 * (QUADRANT / 2) * PLANE_DIM +
          2 * (QUADRANT % 2);
      localparam C0 = FIRST_CELL;
      localparam C1 = FIRST_CELL + 1;
      localparam C2 = FIRST_CELL + PLANE_DIM;
      localparam C3 = FIRST_CELL + PLANE_DIM + 1;

      wire [     ENERGY_W-1:0] member_0;
      wire [     ENERGY_W-1:0] member_1;
      wire [     ENERGY_W-1:0] member_2;
      wire [     ENERGY_W-1:0] member_3;
      wire [MEMBERS*SUM_W-1:0] rows;
      wire [        SUM_W-1:0] save_next;
      wire [        SUM_W-1:0] carry_next;
      wire [        PAIRS-1:0] at_least_next;
      wire [      SCODE_W-1:0] code;
      reg  [        SUM_W-1:0] save_reg;
      reg  [        SUM_W-1:0] carry_reg;
      reg  [        PAIRS-1:0] at_least_reg;
      reg  [        SUM_W-1:0] sum_reg;
      reg  [        POS_W-1:0] position_reg;
      reg  [        POS_W-1:0] position_next;

      assign member_0 = energy[C0*ENERGY_W+:ENERGY_W];
      assign member_1 = energy[C1*ENERGY_W+:ENERGY_W];
      assign member_2 = energy[C2*ENERGY_W+:ENERGY_W];
      assign member_3 = energy[C3*ENERGY_W+:ENERGY_W];

      // Compress and compare
      assign rows = {
        {(SUM_W - ENERGY_W) {1'b0}},
        member_3,
        {(SUM_W - ENERGY_W) {1'b0}},
        member_2,
        {(SUM_W - ENERGY_W) {1'b0}},
        member_1,
        {(SUM_W - ENERGY_W) {1'b0}},
        member_0
      };

      mt_csa_tree #(
          .ROWS (MEMBERS),
          .WIDTH(SUM_W)
      ) u_compress (
          .rows     (rows),
          .sum_save (save_next),
          .sum_carry(carry_next)
      );

      assign at_least_next[0] = member_0 >= member_1;
      assign at_least_next[1] = member_0 >= member_2;
      assign at_least_next[2] = member_0 >= member_3;
      assign at_least_next[3] = member_1 >= member_2;
      assign at_least_next[4] = member_1 >= member_3;
      assign at_least_next[5] = member_2 >= member_3;

      always @(posedge clk) begin
        if (tok_valid[COMPRESS_POS]) begin
          save_reg     <= save_next;
          carry_reg    <= carry_next;
          at_least_reg <= at_least_next;
        end
      end

      // Resolve the sum and the largest member
      //
      // A member wins when it is above every member at a lower position and at least every
      // member at a higher one, which gives ties to the lower position.
      always @(*) begin
        if (at_least_reg[0] && at_least_reg[1] && at_least_reg[2]) begin
          position_next = 2'd0;
        end else if (!at_least_reg[0] && at_least_reg[3] && at_least_reg[4]) begin
          position_next = 2'd1;
        end else if (!at_least_reg[1] && !at_least_reg[3] && at_least_reg[5]) begin
          position_next = 2'd2;
        end else begin
          position_next = 2'd3;
        end
      end

      always @(posedge clk) begin
        if (tok_valid[ADD_POS]) begin
          sum_reg      <= save_reg + carry_reg;
          position_reg <= position_next;
        end
      end

      // Code of the sum, waiting until the field is due
      mt_energy_code #(
          .VALUE_W(SUM_W),
          .EXP_W  (`MT_STC_EXP_W)
      ) u_code (
          .value(sum_reg),
          .code (code)
      );

      assign field_next[group*FIELD_W+:FIELD_W] = {position_reg, code};
    end
  endgenerate

  reg [STC_W-1:0] field_reg;
  reg [STC_W-1:0] stc_reg;

  always @(posedge clk) begin
    if (tok_valid[CODE_POS]) begin
      field_reg <= field_next;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[OUT_POS]) begin
      stc_reg <= field_reg;
    end
  end

  assign stc_payload = stc_reg;

  // Repeater delay line
  wire [REPEAT_STAGES*RAW_W-1:0] repeat_stage;

  genvar stage;
  generate
    for (stage = 0; stage < REPEAT_STAGES; stage = stage + 1) begin : g_repeat
      localparam LOAD_POS = REPEAT_FIRST_POS + stage * SLOT;
      wire [RAW_W-1:0] source;
      reg  [RAW_W-1:0] codes_reg;

      if (stage == 0) begin : g_first
        assign source = cell_code;
      end else begin : g_later
        assign source = repeat_stage[(stage-1)*RAW_W+:RAW_W];
      end

      always @(posedge clk) begin
        if (tok_valid[LOAD_POS]) begin
          codes_reg <= source;
        end
      end

      assign repeat_stage[stage*RAW_W+:RAW_W] = codes_reg;
    end
  endgenerate

  assign raw_payload = repeat_stage[(REPEAT_STAGES-1)*RAW_W+:RAW_W];

endmodule
