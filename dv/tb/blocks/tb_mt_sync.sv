// Self-checking test of mt_sync: random input changes between edges, q follows two edges later.
module tb_mt_sync;

  localparam int CYCLES = 4000;
  localparam int WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'h9;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [WIDTH-1:0] d = '0;
  wire  [WIDTH-1:0] q;

  logic [WIDTH-1:0] model_meta;
  logic [WIDTH-1:0] model_q;
  int               errors = 0;

  mt_sync #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .d(d),
      .q(q)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_meta <= RESET_VALUE;
      model_q <= RESET_VALUE;
    end else begin
      model_meta <= d;
      model_q <= model_meta;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_sync: %s (t=%0t)", msg, $time);
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1;
    if (q !== RESET_VALUE) fail($sformatf("in reset q=%h, expected %h", q, RESET_VALUE));
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < CYCLES; i++) begin
      @(posedge clk);
      // Change d at a random time away from the edges, as an asynchronous source would.
      repeat ($urandom_range(1, 8)) #1;
      if ($urandom_range(0, 1) == 0) d = WIDTH'($urandom());
      if (i == CYCLES / 2) rst_n = 1'b0;
      if (i == CYCLES / 2 + 3) rst_n = 1'b1;
      @(negedge clk);
      if (q !== model_q) fail($sformatf("q=%h, expected %h", q, model_q));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_sync: %0d errors", errors);
    end
    $display("PASS tb_mt_sync");
    $finish;
  end

endmodule
