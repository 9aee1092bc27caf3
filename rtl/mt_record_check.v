// Checks the record that the selector hands to the payload buffer. At position 58 we count the map
// and register the count, and at 59 we compare that count, the count field and the length, and
// find how many cells of the record are kept in the queue. In the automatic modes the same compare
// picks between the whole record, masked to its length, and its header alone.

`include "mt_defs.vh"

module mt_record_check #(
    parameter OCC_W   = 13,
    parameter WHOLE_W = `MT_REC_EMPTY_W + `MT_CELLS * `MT_ECODE_W
) (
    input  wire                                             clk,
    input  wire                                             count_en,
    /* verilator lint_off UNUSEDSIGNAL */  // the record's own flag is never read
    input  wire [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                          `MT_START_W-1:0] record_length,
    input  wire [                      `MT_REC_COUNT_W-1:0] record_cells,
    input  wire [                                OCC_W-1:0] free,
    input  wire [                            `MT_CAP_W-1:0] cfg_buf_payload_cap,
    input  wire [                       `MT_AUTO_MAX_W-1:0] cfg_buf_auto_max_cells,
    output wire [                      `MT_REC_COUNT_W-1:0] cut_next,
    output wire                                             short_next,
    output wire                                             choose_record,
    output wire                                             record_bad,
    output wire [                              WHOLE_W-1:0] auto_payload
);

  localparam CELLS = `MT_CELLS;
  localparam ECODE_W = `MT_ECODE_W;
  localparam CNUM_W = `MT_CNUM_W;
  localparam COUNT_W = `MT_REC_COUNT_W;
  localparam LENGTH_W = `MT_START_W;
  localparam EMPTY_W = `MT_REC_EMPTY_W;
  localparam TRUNC_BIT = CNUM_W + COUNT_W;
  localparam LINK_BIT = TRUNC_BIT + 1;
  localparam STROBE_BIT = TRUNC_BIT + 2;
  localparam MAP_LSB = TRUNC_BIT + 3;

  // Map count
  //
  // The map is counted in the cycle before the record is used and the count is registered, so
  // neither the tree nor its carry chain sits in front of the 400-bit select of the automatic modes.
  // The map comes from the selector a cycle ahead of the header for this.
  wire [COUNT_W-1:0] map_save;
  wire [COUNT_W-1:0] map_carry;
  reg  [COUNT_W-1:0] map_count_reg;

  mt_population_count #(
      .BITS (CELLS),
      .WIDTH(COUNT_W)
  ) u_map_count (
      .bits       (record[EMPTY_W-1:MAP_LSB]),
      .count_save (map_save),
      .count_carry(map_carry)
  );

  always @(posedge clk) begin
    if (count_en) begin
      map_count_reg <= map_save + map_carry;
    end
  end

  // Map count, count field and length
  wire [COUNT_W-1:0] record_count;
  wire [LENGTH_W-1:0] count_length;
  wire length_disagree;
  wire map_disagree;

  assign record_count = record[TRUNC_BIT-1:CNUM_W];
  assign count_length = EMPTY_W[LENGTH_W-1:0] + {record_count, 3'b000} - {3'b000, record_count};
  assign length_disagree = record_length != count_length;
  assign map_disagree = map_count_reg != record_count;

  // Cells kept in the queue
  //
  // The record keeps the smallest of the map count, the count field, the cells its length gives,
  // 48, and the cells that fit the free space. An upset raises or lowers only one of the first
  // three, so the smallest never appends more than the crossing's record. Each bound is a
  // thermometer over the number of cells (bit k - 1 set when k cells pass), so the smallest bound
  // is their AND and the cut is its top edge. A record whose three values disagree is flagged like
  // one cut to its room, even when nothing is lost, because its map and codes may no longer pair up.
  wire    [  CELLS-1:0] map_passes;
  wire    [  CELLS-1:0] count_passes;
  wire    [  CELLS-1:0] length_passes;
  wire    [  CELLS-1:0] fits;
  wire    [  CELLS-1:0] wanted;
  wire    [    CELLS:0] kept_top;
  reg     [COUNT_W-1:0] kept_count;
  integer               kept_index;

  genvar cells_kept;
  generate
    for (cells_kept = 1; cells_kept <= CELLS; cells_kept = cells_kept + 1) begin : g_fit
      localparam [COUNT_W-1:0] FIT_COUNT = cells_kept;
      localparam [LENGTH_W-1:0] FIT_LENGTH = EMPTY_W + ECODE_W * cells_kept;
      assign map_passes[cells_kept-1]    = map_count_reg >= FIT_COUNT;
      assign count_passes[cells_kept-1]  = record_count >= FIT_COUNT;
      assign length_passes[cells_kept-1] = record_length >= FIT_LENGTH;
      assign fits[cells_kept-1]          = free >= {{(OCC_W - LENGTH_W) {1'b0}}, FIT_LENGTH};
    end
  endgenerate

  assign wanted   = map_passes & count_passes & length_passes;
  assign kept_top = {1'b0, wanted & fits};

  always @(*) begin
    kept_count = {COUNT_W{1'b0}};
    for (kept_index = 1; kept_index <= CELLS; kept_index = kept_index + 1) begin
      if (kept_top[kept_index-1] && !kept_top[kept_index]) begin
        kept_count = kept_count | kept_index[COUNT_W-1:0];
      end
    end
  end

  assign short_next = |(wanted & ~fits) | length_disagree | map_disagree;
  assign cut_next   = kept_count;

  // Whole record of the automatic modes
  //
  // A record whose three values disagree, or one longer than P, can only come from an upset. It
  // leaves as its header alone, with no cells and its own truncation bit, so that a back end never
  // reads energies that are not there.
  wire                  disagree;
  wire                  record_long;
  reg     [WHOLE_W-1:0] length_mask;
  wire    [WHOLE_W-1:0] whole_record;
  wire    [WHOLE_W-1:0] header_record;
  integer               length_index;

  assign choose_record = record_cells <= cfg_buf_auto_max_cells;
  assign disagree = length_disagree | map_disagree;
  assign record_long = record_length > cfg_buf_payload_cap;
  assign record_bad = disagree | record_long;

  always @(*) begin
    for (length_index = 0; length_index < WHOLE_W; length_index = length_index + 1) begin
      length_mask[length_index] = length_index < record_length;
    end
  end

  assign whole_record = record[WHOLE_W-1:0] & length_mask;
  assign header_record = {
    {(WHOLE_W - EMPTY_W) {1'b0}},
    {CELLS{1'b0}},
    record[STROBE_BIT],
    record[LINK_BIT],
    1'b1,
    {COUNT_W{1'b0}},
    record[CNUM_W-1:0]
  };
  assign auto_payload = record_bad ? header_record : whole_record;

endmodule
