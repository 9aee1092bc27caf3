// Pattern and snapshot windows of the register map. A read sends its row request in the cycle
// before the I2C target takes the byte (read_ahead), and the byte that comes back is muxed into
// read_data at the take. A pattern window access is judged against the generator's ownership in
// the cycle in which it uses the port: the read-ahead cycle for a read, the apply cycle for a write.
`include "mt_defs.vh"

module mt_cfg_windows (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [`MT_REGISTER_ADDR_W-1:0] reg_addr,
    input  wire                           read_ahead,
    input  wire [     `MT_REGISTER_W-1:0] register_read_data,
    output reg  [     `MT_REGISTER_W-1:0] read_data,
    input  wire                           apply_valid,
    input  wire [`MT_REGISTER_ADDR_W-1:0] apply_addr,
    input  wire [     `MT_REGISTER_W-1:0] apply_data,
    input  wire                           pattern_owned,
    output wire                           pattern_refused,
    output wire                           pattern_win_read,
    output wire                           pattern_win_write,
    output wire [ `MT_PATTERN_WIN_ADDR_W-1:0] pattern_win_addr,
    output wire [     `MT_REGISTER_W-1:0] pattern_win_wdata,
    input  wire [     `MT_REGISTER_W-1:0] pattern_win_rdata,
    output wire                           snapshot_win_read,
    output wire [`MT_SNAPSHOT_WIN_ADDR_W-1:0] snapshot_win_addr,
    input  wire [     `MT_REGISTER_W-1:0] snapshot_win_rdata,
    output wire                           upset
);

  localparam ADDR_W = `MT_REGISTER_ADDR_W;
  localparam DATA_W = `MT_REGISTER_W;
  localparam PATTERN_OFFSET_W = `MT_PATTERN_WIN_ADDR_W;
  localparam SNAPSHOT_OFFSET_W = `MT_SNAPSHOT_WIN_ADDR_W;
  localparam [ADDR_W-1:0] PATTERN_BASE = `MT_PATTERN_WINDOW_BASE;
  localparam [ADDR_W-1:0] SNAPSHOT_BASE = `MT_SNAPSHOT_WINDOW_BASE;

  // Within an entry's 64 bytes, the twelve words fill bytes 0 to 47
  localparam ENTRY_BYTE_W = 6;
  localparam [ENTRY_BYTE_W-1:0] MAPPED_BYTES = `MT_IN_LINKS * `MT_LINK_W / DATA_W;

  /* verilator lint_off UNUSEDSIGNAL */
  // The entry bits play no part in whether a byte is mapped
  function pattern_mapped;
    input [ADDR_W-1:0] addr;
    begin
      pattern_mapped = (addr[ADDR_W-1:PATTERN_OFFSET_W] == PATTERN_BASE[ADDR_W-1:PATTERN_OFFSET_W]) &
          (addr[ENTRY_BYTE_W-1:0] < MAPPED_BYTES);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read side
  wire pattern_read_mapped;
  wire snapshot_read_hit;

  assign pattern_read_mapped = read_ahead & pattern_mapped(reg_addr);
  assign snapshot_read_hit = read_ahead &
      (reg_addr[ADDR_W-1:SNAPSHOT_OFFSET_W] == SNAPSHOT_BASE[ADDR_W-1:SNAPSHOT_OFFSET_W]);

  assign pattern_win_read = pattern_read_mapped & ~pattern_owned;
  assign snapshot_win_read = snapshot_read_hit;
  assign snapshot_win_addr = reg_addr[SNAPSHOT_OFFSET_W-1:0];

  // Write side
  wire pattern_write_mapped;

  assign pattern_write_mapped = apply_valid & pattern_mapped(apply_addr);
  assign pattern_win_write = pattern_write_mapped & ~pattern_owned;
  assign pattern_win_wdata = apply_data;

  // The I2C timing keeps a read-ahead at least a byte away from any applied write, so the read
  // takes the shared address lines without a conflict check.
  assign pattern_win_addr = read_ahead ? reg_addr[PATTERN_OFFSET_W-1:0] :
      apply_addr[PATTERN_OFFSET_W-1:0];

  assign pattern_refused = (pattern_read_mapped | pattern_write_mapped) & pattern_owned;

  // Window byte at the take
  wire pattern_served_reg;
  wire snapshot_served_reg;

  mt_tmr_reg #(
      .WIDTH(2)
  ) u_served (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({pattern_win_read, snapshot_win_read}),
      .q       ({pattern_served_reg, snapshot_served_reg}),
      .mismatch(upset)
  );

  // Window pages read 0 in the register bank, so an unmapped or refused byte reads 0 here too.
  always @* begin
    if (pattern_served_reg) begin
      read_data = pattern_win_rdata;
    end else if (snapshot_served_reg) begin
      read_data = snapshot_win_rdata;
    end else begin
      read_data = register_read_data;
    end
  end

endmodule
