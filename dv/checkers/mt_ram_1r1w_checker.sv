// Bound checker for mt_ram_1r1w: addresses inside the rows, read latency, hold while idle, old data
// on read-during-write, no access taken in reset.
`include "mt_antecedent.svh"

module mt_ram_1r1w_checker #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_wr_en,
    input logic [$clog2(DEPTH)-1:0] s_wr_addr,
    input logic [        WIDTH-1:0] s_wr_data,
    input logic                     s_rd_en,
    input logic [$clog2(DEPTH)-1:0] s_rd_addr,
    input logic [        WIDTH-1:0] m_rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic write_taken;
  logic read_taken;

  assign write_taken = rst_n && s_wr_en;
  assign read_taken  = rst_n && s_rd_en;

  // Every address taken is known and below DEPTH
  `MT_ANTECEDENT(mt_ram_1r1w_checker, a_read_addr_in_rows, clk, !reset_seen, read_taken)
  a_read_addr_in_rows :
  assert property (@(posedge clk) disable iff (!reset_seen) read_taken |-> !$isunknown(
      s_rd_addr
  ) && s_rd_addr < DEPTH)
  else $error("read of row %0d, the RAM has %0d rows", s_rd_addr, DEPTH);

  `MT_ANTECEDENT(mt_ram_1r1w_checker, a_write_addr_in_rows, clk, !reset_seen, write_taken)
  a_write_addr_in_rows :
  assert property (@(posedge clk) disable iff (!reset_seen) write_taken |-> !$isunknown(
      s_wr_addr
  ) && s_wr_addr < DEPTH)
  else $error("write of row %0d, the RAM has %0d rows", s_wr_addr, DEPTH);

  c_read_last_row :
  cover property (@(posedge clk) read_taken && s_rd_addr == DEPTH - 1);
  c_write_last_row :
  cover property (@(posedge clk) write_taken && s_wr_addr == DEPTH - 1);

  // A read is taken only outside reset, so the output holds in reset as well.
  `MT_ANTECEDENT(mt_ram_1r1w_checker, a_hold_when_idle, clk, !reset_seen, !read_taken)
  a_hold_when_idle :
  assert property (@(posedge clk) disable iff (!reset_seen) !read_taken |=> m_rd_data === $past(
      m_rd_data
  ));

  // Written in one cycle, read in the next: the read returns the written word.
  `MT_ANTECEDENT(mt_ram_1r1w_checker, a_write_then_read, clk, !reset_seen, $past(write_taken)
                 && read_taken && (s_rd_addr == $past(s_wr_addr)))
  a_write_then_read :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(
      write_taken
  ) && read_taken && (s_rd_addr == $past(
      s_wr_addr
  )) |=> m_rd_data == $past(
      s_wr_data, 2
  ));

  // Read-during-write to the same address returns the old word (here the one written a cycle before).
  `MT_ANTECEDENT(mt_ram_1r1w_checker, a_read_during_write_old, clk, !reset_seen, $past(write_taken)
                 && write_taken && read_taken && (s_wr_addr == $past(s_wr_addr)
                 ) && (s_rd_addr == s_wr_addr))
  a_read_during_write_old :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(
      write_taken
  ) && write_taken && read_taken && (s_wr_addr == $past(
      s_wr_addr
  )) && (s_rd_addr == s_wr_addr) |=> m_rd_data == $past(
      s_wr_data, 2
  ));

  // Last write taken, kept through reset
  // A write offered in reset must not replace it, so a later read of that row still returns it,
  // including a read in the first cycle after reset. These flops have no reset because the stored
  // words survive reset too. A plain always block lets the initial block set written as well.
  logic              written;
  logic [ADDR_W-1:0] written_addr;
  logic [ WIDTH-1:0] written_data;

  initial written = 1'b0;

  always @(posedge clk) begin
    if (write_taken) begin
      written      <= 1'b1;
      written_addr <= s_wr_addr;
      written_data <= s_wr_data;
    end
  end

  `MT_ANTECEDENT(mt_ram_1r1w_checker, a_read_last_write, clk, !reset_seen,
                 written === 1'b1 && read_taken && s_rd_addr == written_addr)
  a_read_last_write :
  assert property (@(posedge clk) disable iff (!reset_seen) written === 1'b1 && read_taken && s_rd_addr == written_addr |=>
      m_rd_data == $past(
      written_data
  ));

  c_write_in_reset :
  cover property (@(posedge clk) !rst_n && s_wr_en);
  c_read_in_reset :
  cover property (@(posedge clk) !rst_n && s_rd_en);
  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_wr_en && s_rd_en);

endmodule

bind mt_ram_1r1w mt_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mt_ram_1r1w_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_wr_en(s_wr_en),
    .s_wr_addr(s_wr_addr),
    .s_wr_data(s_wr_data),
    .s_rd_en(s_rd_en),
    .s_rd_addr(s_rd_addr),
    .m_rd_data(m_rd_data)
);
