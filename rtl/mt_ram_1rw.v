// One-port RAM, one cycle read latency; m_rd_data holds in every cycle that does not read.
// A cycle with s_en high reads the row, or writes it when s_we is also high. No access is taken
// while rst_n is low, and the stored words keep their values through reset. Addresses must stay
// below DEPTH. In the flop array a read past the last row is not taken and a write there is
// dropped, so a stray address can neither return an undefined word nor reach a real row.
// Above MACRO_MIN_BITS, and only when MT_RAM_MACRO is defined, mt_ram_1rw_macro replaces the array.
module mt_ram_1rw #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_en,
    input  wire                     s_we,
    input  wire [$clog2(DEPTH)-1:0] s_addr,
    input  wire [        WIDTH-1:0] s_wr_data,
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
      mt_ram_1rw_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk      (clk),
          .rst_n    (rst_n),
          .s_en     (s_en),
          .s_we     (s_we),
          .s_addr   (s_addr),
          .s_wr_data(s_wr_data),
          .m_rd_data(m_rd_data)
      );
`endif
    end else begin : g_array
      reg  [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg  [WIDTH-1:0] rd_data_reg;
      wire             write_en;
      wire             read_en;

      assign write_en  = s_en & s_we & rst_n;
      assign read_en   = s_en & ~s_we & rst_n;
      assign m_rd_data = rd_data_reg;

      // Each row compare is an if of its own right around the index, because only there does
      // synthesis see that the index stays inside the array.
      always @(posedge clk) begin
        if (write_en) begin
          if ({1'b0, s_addr} < ROWS) begin
            mem_reg[s_addr] <= s_wr_data;
          end
        end
      end

      always @(posedge clk) begin
        if (read_en) begin
          if ({1'b0, s_addr} < ROWS) begin
            rd_data_reg <= mem_reg[s_addr];
          end
        end
      end
    end
  endgenerate

endmodule
