// Test of the reset synchronizer and the hardened cells with a clock that runs before the first reset.
module tb_mt_prereset;

  localparam int EARLY_EDGES = 6;
  localparam int CYCLES = 400;
  localparam int WIDTH = 8;
  localparam logic [WIDTH-1:0] REG_RESET = 8'h5A;
  localparam logic BIT_RESET = 1'b1;

  logic             clk = 1'b0;
  logic             rst_n_async = 1'b1;
  wire              rst_n;
  wire              sync_mismatch;
  logic             en = 1'b0;
  logic [WIDTH-1:0] d = '0;
  wire  [WIDTH-1:0] q;
  wire              reg_mismatch;
  wire              bit_q;
  wire              bit_mismatch;

  logic [WIDTH-1:0] model_q;
  logic             model_bit;
  int               errors = 0;

  mt_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n),
      .mismatch   (sync_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(REG_RESET)
  ) u_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .d       (d),
      .q       (q),
      .mismatch(reg_mismatch)
  );

  mt_dice_bit #(
      .RESET_VALUE(BIT_RESET)
  ) u_bit (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (en),
      .d       (d[0]),
      .q       (bit_q),
      .mismatch(bit_mismatch)
  );

  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_prereset: %s (t=%0t)", msg, $time);
  endtask

  // Loads and holds after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      model_q   <= REG_RESET;
      model_bit <= BIT_RESET;
    end else if (en) begin
      model_q   <= d;
      model_bit <= d[0];
    end
  end

  initial begin
    // Random start state, clock running, nothing checked
    repeat (EARLY_EDGES) @(posedge clk);

    // Asynchronous assertion between edges
    #2 rst_n_async = 1'b0;
    #1;
    if (rst_n !== 1'b0) fail("rst_n_sync not low right after rst_n_async fell");
    repeat (3) @(posedge clk);
    #1;
    if (q !== REG_RESET) fail($sformatf("register %h in reset, expected %h", q, REG_RESET));
    if (bit_q !== BIT_RESET) fail($sformatf("cell %b in reset, expected %b", bit_q, BIT_RESET));

    // Release on the second edge that samples rst_n_async high
    @(negedge clk);
    rst_n_async = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b0) fail("rst_n_sync high after one edge");
    @(posedge clk);
    #1;
    if (rst_n !== 1'b1) fail("rst_n_sync still low after the second edge");

    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      if (q !== model_q) fail($sformatf("register %h, expected %h", q, model_q));
      if (bit_q !== model_bit) fail($sformatf("cell %b, expected %b", bit_q, model_bit));
      en = 1'($urandom_range(0, 1));
      d  = WIDTH'($urandom());
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_prereset: %0d errors", errors);
    end
    $display("PASS tb_mt_prereset");
    $finish;
  end

endmodule
