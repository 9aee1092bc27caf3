// Start offsets of the records in the payload buffer whose first bit no frame has taken yet, oldest
// first, as distances from the read pointer. A drain takes every start below the bits the frame
// takes and moves the rest down by that amount; a push adds the start of the record just appended.
// Everything here is triplicated.

`include "mt_defs.vh"

module mt_record_bounds #(
    parameter DEPTH    = 12,
    parameter OFFSET_W = 13,
    parameter TAKE_W   = 9
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     drain,
    input  wire                     clear,
    input  wire [       TAKE_W-1:0] take,
    input  wire                     push,
    input  wire [     OFFSET_W-1:0] push_offset,
    output wire [`MT_POINTER_W-1:0] pointer,
    output wire                     upset
);

  localparam INDEX_W = $clog2(DEPTH);
  localparam POINTER_W = `MT_POINTER_W;
  localparam ENTRY_W = OFFSET_W + 1;
  localparam [POINTER_W-1:0] POINTER_NONE = `MT_POINTER_NONE;
  localparam [INDEX_W:0] LAST = DEPTH[INDEX_W:0] - 1'b1;
  localparam [INDEX_W:0] WRAP = DEPTH[INDEX_W:0];

  // Ring indices
  wire [       INDEX_W-1:0] head_index;
  wire [       INDEX_W-1:0] push_index;
  wire [       INDEX_W-1:0] head_index_next;
  wire [       INDEX_W-1:0] push_index_next;
  wire                      head_upset;
  wire                      push_upset;

  // Entries
  wire [         DEPTH-1:0] taken;
  wire [         DEPTH-1:0] entry_valid;
  wire [DEPTH*OFFSET_W-1:0] entry_offset;
  wire [         DEPTH-1:0] entry_upset;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire [OFFSET_W-1:0] offset;
      wire [  OFFSET_W:0] remaining;
      wire [ ENTRY_W-1:0] drained;
      wire [ ENTRY_W-1:0] pushed;
      wire [ ENTRY_W-1:0] state_q;
      wire [ ENTRY_W-1:0] state_d;
      wire                is_push;

      assign offset = state_q[OFFSET_W-1:0];
      assign entry_valid[entry] = state_q[OFFSET_W];
      assign entry_offset[entry*OFFSET_W+:OFFSET_W] = offset;

      // The borrow of offset - take says the frame takes this start
      assign remaining = {1'b0, offset} - {{(OFFSET_W + 1 - TAKE_W) {1'b0}}, take};
      assign taken[entry] = entry_valid[entry] & remaining[OFFSET_W];
      assign drained = {
        entry_valid[entry] & ~remaining[OFFSET_W] & ~clear, remaining[OFFSET_W-1:0]
      };
      assign is_push = push && (push_index == entry);
      assign pushed = is_push ? {1'b1, push_offset} : state_q;
      assign state_d = drain ? drained : pushed;

      mt_tmr_reg #(
          .WIDTH      (ENTRY_W),
          .RESET_VALUE({ENTRY_W{1'b0}})
      ) u_entry (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (drain | is_push),
          .d       (state_d),
          .q       (state_q),
          .mismatch(entry_upset[entry])
      );
    end
  endgenerate

  // Oldest start, if this frame takes it
  reg     [POINTER_W-1:0] head_pointer;
  reg                     head_taken;
  integer                 oldest;

  always @(*) begin
    head_pointer = {POINTER_W{1'b0}};
    head_taken   = 1'b0;
    for (oldest = 0; oldest < DEPTH; oldest = oldest + 1) begin
      if (head_index == oldest[INDEX_W-1:0]) begin
        head_pointer = entry_offset[oldest*OFFSET_W+:POINTER_W];
        head_taken   = taken[oldest];
      end
    end
  end

  assign pointer = head_taken ? head_pointer : POINTER_NONE;

  // Number of starts taken
  reg     [INDEX_W:0] taken_count;
  integer             slot;

  always @(*) begin
    taken_count = {(INDEX_W + 1) {1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      taken_count = taken_count + {{INDEX_W{1'b0}}, taken[slot]};
    end
  end

  wire [INDEX_W+1:0] head_sum;

  assign head_sum = {1'b0, head_index} + {1'b0, taken_count};
  assign head_index_next = clear ? push_index :
      (head_sum >= {1'b0, WRAP}) ? head_sum[INDEX_W-1:0] - WRAP[INDEX_W-1:0] : head_sum[INDEX_W-1:0];
  assign push_index_next = ({1'b0, push_index} == LAST) ? {INDEX_W{1'b0}} : push_index + 1'b1;

  mt_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE({INDEX_W{1'b0}})
  ) u_head_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (drain),
      .d       (head_index_next),
      .q       (head_index),
      .mismatch(head_upset)
  );

  mt_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE({INDEX_W{1'b0}})
  ) u_push_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (push),
      .d       (push_index_next),
      .q       (push_index),
      .mismatch(push_upset)
  );

  assign upset = head_upset | push_upset | (|entry_upset);

endmodule
