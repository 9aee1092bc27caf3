// Testbench model of fakeram7_128x64, written from the pins and timing arcs of its Liberty
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  // The Liberty gives rd_out only for a read, so after a write or an idle edge the model makes it
  // unknown to catch any reliance on it. An unknown enable or address spoils the whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (int row = 0; row < 128; row++) begin
        mem[row] <= 'x;
      end
    end
  end

endmodule
