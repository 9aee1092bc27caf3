// Bound checker for mt_ram_1rw: addresses inside the rows, read latency, hold while not reading,
// no access taken in reset.
`include "mt_antecedent.svh"

module mt_ram_1rw_checker #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_en,
    input logic                     s_we,
    input logic [$clog2(DEPTH)-1:0] s_addr,
    input logic [        WIDTH-1:0] s_wr_data,
    input logic [        WIDTH-1:0] m_rd_data
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic write_taken;
  logic read_taken;

  assign write_taken = rst_n && s_en && s_we;
  assign read_taken  = rst_n && s_en && !s_we;

  // Every address taken is known and below DEPTH
  `MT_ANTECEDENT(mt_ram_1rw_checker, a_addr_in_rows, clk, !reset_seen, rst_n && s_en)
  a_addr_in_rows :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_n && s_en |-> !$isunknown(
      s_we
  ) && !$isunknown(
      s_addr
  ) && s_addr < DEPTH)
  else $error("access of row %0d, the RAM has %0d rows", s_addr, DEPTH);

  c_read_last_row :
  cover property (@(posedge clk) read_taken && s_addr == DEPTH - 1);
  c_write_last_row :
  cover property (@(posedge clk) write_taken && s_addr == DEPTH - 1);

  // A write or an idle cycle leaves the output as it was
  `MT_ANTECEDENT(mt_ram_1rw_checker, a_hold_when_not_reading, clk, !reset_seen, !read_taken)
  a_hold_when_not_reading :
  assert property (@(posedge clk) disable iff (!reset_seen) !read_taken |=> m_rd_data === $past(
      m_rd_data
  ));

  // Written in one cycle, read in the next: the read returns the written word
  `MT_ANTECEDENT(mt_ram_1rw_checker, a_write_then_read, clk, !reset_seen, $past(write_taken)
                 && read_taken && (s_addr == $past(s_addr)))
  a_write_then_read :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(
      write_taken
  ) && read_taken && (s_addr == $past(
      s_addr
  )) |=> m_rd_data == $past(
      s_wr_data, 2
  ));

endmodule
