// ASAP7 register-file macro (fakeregfile_128x64) behind mt_ram_1r1w, with the wrapper's read
// latency, hold and read-during-write rules kept outside the macro. The macro registers its read
// data on the clock edge, so the one-cycle latency comes for free. Its Liberty says nothing about a
// read and a write to the same row on one edge, nor about the outputs while the read is off, so we
// hold every write for a cycle and serve a read of that row from the held copy, and a side register
// keeps m_rd_data steady between reads and through reset.
module mt_ram_macro #(
    parameter WIDTH = 64,
    parameter DEPTH = 128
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

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;

  generate
    if (WIDTH != MACRO_WIDTH || DEPTH > MACRO_DEPTH || ADDR_W != MACRO_ADDR_W) begin : g_no_fit
      $error(
          "mt_ram_macro: %0d rows of %0d bits do not fit fakeregfile_128x64 (64-bit rows, 65 to 128 rows)",
          DEPTH,
          WIDTH
      );
    end else begin : g_regfile
      reg               pending_en_reg;
      reg  [ADDR_W-1:0] pending_addr_reg;
      reg  [ WIDTH-1:0] pending_data_reg;
      wire              pending_hit;
      reg               side_sel_reg;
      reg  [ WIDTH-1:0] side_data_reg;
      wire [ WIDTH-1:0] macro_rd_data;
      wire [ WIDTH-1:0] write_mask;
      wire              write_en;
      wire              read_en;

      assign write_en = s_wr_en & rst_n;
      assign read_en  = s_rd_en & rst_n;

      // Write held one cycle
      // A write taken on the last edge before reset still reaches the macro on the first edge in
      // reset, because the macro samples the held enable before reset clears it.
      always @(posedge clk) begin
        if (!rst_n) begin
          pending_en_reg <= 1'b0;
        end else begin
          pending_en_reg <= s_wr_en;
        end
      end

      always @(posedge clk) begin
        if (write_en) begin
          pending_addr_reg <= s_wr_addr;
          pending_data_reg <= s_wr_data;
        end
      end

      // Read of the held row
      assign pending_hit = pending_en_reg && (pending_addr_reg == s_rd_addr);

      // Side register for bypass and hold
      always @(posedge clk) begin
        if (!rst_n) begin
          side_sel_reg <= 1'b1;
        end else begin
          side_sel_reg <= s_rd_en ? pending_hit : 1'b1;
        end
      end

      always @(posedge clk) begin
        if (read_en) begin
          side_data_reg <= pending_data_reg;
        end else begin
          side_data_reg <= m_rd_data;
        end
      end

      assign m_rd_data  = side_sel_reg ? side_data_reg : macro_rd_data;

      // The design never masks a write, so every mask bit is tied to write
      assign write_mask = {WIDTH{1'b1}};

      fakeregfile_128x64 u_regfile (
          .rclk     (clk),
          .ren_in   (read_en),
          .raddr_in (s_rd_addr),
          .rdata_out(macro_rd_data),
          .wclk     (clk),
          .wen_in   (pending_en_reg),
          .waddr_in (pending_addr_reg),
          .wdata_in (pending_data_reg),
          .wmask_in (write_mask)
      );
    end
  endgenerate

endmodule
