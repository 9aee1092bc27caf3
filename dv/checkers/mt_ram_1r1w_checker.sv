// Bound checker for mt_ram_1r1w: read latency, hold while idle, old data on read-during-write.
module mt_ram_1r1w_checker #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     s_wr_en,
    input logic [$clog2(DEPTH)-1:0] s_wr_addr,
    input logic [        WIDTH-1:0] s_wr_data,
    input logic                     s_rd_en,
    input logic [$clog2(DEPTH)-1:0] s_rd_addr,
    input logic [        WIDTH-1:0] m_rd_data
);

  a_hold_when_idle :
  assert property (@(posedge clk) !s_rd_en |=> m_rd_data === $past(m_rd_data));

  // Written in one cycle, read in the next: the read returns the written word.
  a_write_then_read :
  assert property (@(posedge clk) $past(
      s_wr_en
  ) && s_rd_en && (s_rd_addr == $past(
      s_wr_addr
  )) |=> m_rd_data == $past(
      s_wr_data, 2
  ));

  // Read-during-write to the same address returns the old word (here the one written a cycle before).
  a_read_during_write_old :
  assert property (@(posedge clk) $past(
      s_wr_en
  ) && s_wr_en && s_rd_en && (s_wr_addr == $past(
      s_wr_addr
  )) && (s_rd_addr == s_wr_addr) |=> m_rd_data == $past(
      s_wr_data, 2
  ));

endmodule

bind mt_ram_1r1w mt_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mt_ram_1r1w_checker (
    .clk(clk),
    .s_wr_en(s_wr_en),
    .s_wr_addr(s_wr_addr),
    .s_wr_data(s_wr_data),
    .s_rd_en(s_rd_en),
    .s_rd_addr(s_rd_addr),
    .m_rd_data(m_rd_data)
);
