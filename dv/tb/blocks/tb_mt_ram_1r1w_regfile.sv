// Testbench model of fakeregfile_128x64, written from the pins and timing arcs of its Liberty
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // The Liberty leaves these cases open, so the model makes them unknown to catch any reliance on
  // them: the outputs while the read is off, and a read of the row being written on the same edge.
  always @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && raddr_in === waddr_in) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

  // An unknown write enable or address spoils the whole array
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int row = 0; row < 128; row++) begin
        mem[row] <= 'x;
      end
    end
  end

endmodule
