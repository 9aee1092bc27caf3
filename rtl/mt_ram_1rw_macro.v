// ASAP7 one-port SRAM macro (fakeram7_128x64) behind mt_ram_1rw, with the wrapper's rules kept
// outside the macro. The macro registers its read data on the clock edge, so the one-cycle latency
// comes for free. Its Liberty says nothing about rd_out after a write or while ce_in is low, so a
// side register keeps m_rd_data steady in every cycle that does not read, and through reset.
module mt_ram_1rw_macro #(
    parameter WIDTH = 64,
    parameter DEPTH = 128
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_en,
    input  wire                     s_we,
    input  wire [$clog2(DEPTH)-1:0] s_addr,
    input  wire [        WIDTH-1:0] s_wr_data,
    output wire [        WIDTH-1:0] m_rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W:0] ROWS = DEPTH[ADDR_W:0];
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;

  generate
    if (WIDTH != MACRO_WIDTH || DEPTH > MACRO_DEPTH || ADDR_W != MACRO_ADDR_W) begin : g_no_fit
      $error(
          "mt_ram_1rw_macro: %0d rows of %0d bits do not fit fakeram7_128x64 (64-bit rows, 65 to 128 rows)",
          DEPTH,
          WIDTH
      );
    end else begin : g_sram
      wire             in_rows;
      wire             access_en;
      wire             write_en;
      wire             read_en;
      reg              read_sel_reg;
      reg  [WIDTH-1:0] hold_data_reg;
      wire [WIDTH-1:0] macro_rd_data;

      // Out-of-range rows never reach the macro
      assign in_rows   = ({1'b0, s_addr} < ROWS);
      assign access_en = s_en & rst_n & in_rows;
      assign write_en  = access_en & s_we;
      assign read_en   = access_en & ~s_we;

      // Output select and hold
      always @(posedge clk) begin
        if (!rst_n) begin
          read_sel_reg <= 1'b0;
        end else begin
          read_sel_reg <= read_en;
        end
      end

      always @(posedge clk) begin
        hold_data_reg <= m_rd_data;
      end

      assign m_rd_data = read_sel_reg ? macro_rd_data : hold_data_reg;

      fakeram7_128x64 u_sram (
          .clk    (clk),
          .ce_in  (access_en),
          .we_in  (write_en),
          .addr_in(s_addr),
          .wd_in  (s_wr_data),
          .rd_out (macro_rd_data)
      );
    end
  endgenerate

endmodule
