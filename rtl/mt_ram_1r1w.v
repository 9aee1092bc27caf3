// One-read one-write RAM, one cycle read latency; m_rd_data holds while s_rd_en is low.
// Read-during-write to the same address returns the old data. No read or write is taken while
// rst_n is low, and the stored words keep their values through reset. Addresses must stay below
// DEPTH. In the flop array a read past the last row is not taken and a write there is dropped,
// so a stray address can neither return an undefined word nor reach a real row.
// Above MACRO_MIN_BITS, and only when MT_RAM_MACRO is defined, mt_ram_macro replaces the array. An
// array it cannot hold stops elaboration there rather than turning into flops.
module mt_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_wr_en,
    input  wire [$clog2(DEPTH)-1:0] s_wr_addr,
    input  wire [        WIDTH-1:0] s_wr_data,
    input  wire                     s_rd_en,
    input  wire [$clog2(DEPTH)-1:0] s_rd_addr,
    output wire [        WIDTH-1:0] m_rd_data
);

`ifdef MT_RAM_MACRO
  localparam MACRO_ENABLED = 1;
`else
  localparam MACRO_ENABLED = 0;
`endif
  localparam MACRO_MIN_BITS = 4096;
  localparam USE_MACRO = MACRO_ENABLED && (WIDTH * DEPTH > MACRO_MIN_BITS);
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W:0] ROWS = DEPTH[ADDR_W:0];

  generate
    if (USE_MACRO) begin : g_macro
`ifdef MT_RAM_MACRO
      mt_ram_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk      (clk),
          .rst_n    (rst_n),
          .s_wr_en  (s_wr_en),
          .s_wr_addr(s_wr_addr),
          .s_wr_data(s_wr_data),
          .s_rd_en  (s_rd_en),
          .s_rd_addr(s_rd_addr),
          .m_rd_data(m_rd_data)
      );
`endif
    end else begin : g_array
      reg  [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg  [WIDTH-1:0] rd_data_reg;
      wire             write_en;
      wire             read_en;

      assign write_en  = s_wr_en & rst_n;
      assign read_en   = s_rd_en & rst_n;
      assign m_rd_data = rd_data_reg;

      // Each row compare is an if of its own right around the index, because only there does
      // synthesis see that the index stays inside the array.
      always @(posedge clk) begin
        if (write_en) begin
          if ({1'b0, s_wr_addr} < ROWS) begin
            mem_reg[s_wr_addr] <= s_wr_data;
          end
        end
      end

      always @(posedge clk) begin
        if (read_en) begin
          if ({1'b0, s_rd_addr} < ROWS) begin
            rd_data_reg <= mem_reg[s_rd_addr];
          end
        end
      end
    end
  endgenerate

endmodule
