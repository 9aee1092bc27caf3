// Self-checking test of mt_tmr_reg: random loads, single-copy upsets (one or more bits) by force/release.
module tb_mt_tmr_reg;

  localparam int CYCLES = 4000;
  localparam int UPSET_EVERY = 5;
  localparam int WIDTH = 8;
  localparam logic [WIDTH-1:0] RESET_VALUE = 8'hA5;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             en = 1'b0;
  logic [WIDTH-1:0] d = '0;
  logic [WIDTH-1:0] flip_value;
  wire  [WIDTH-1:0] q;
  wire              mismatch;

  logic [WIDTH-1:0] model_q;
  logic             upset_window = 1'b0;
  int               q_changes = 0;
  int               mismatch_edges = 0;
  int               upsets = 0;
  int               errors = 0;

  mt_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .d(d),
      .q(q),
      .mismatch(mismatch)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_q <= RESET_VALUE;
    end else if (en) begin
      model_q <= d;
    end
  end

  always @(posedge clk) begin
    if (mismatch === 1'b1) begin
      mismatch_edges <= mismatch_edges + 1;
    end
  end

  always @(q) begin
    if (upset_window) begin
      q_changes = q_changes + 1;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_tmr_reg: %s (t=%0t)", msg, $time);
  endtask

  task automatic check_quiet(input string where);
    if (q !== model_q) fail($sformatf("%s: q=%h, expected %h", where, q, model_q));
    if (mismatch !== 1'b0) fail($sformatf("%s: mismatch=%b, expected 0", where, mismatch));
  endtask

  task automatic drive_random();
    en = ($urandom_range(0, 2) == 0);
    d = WIDTH'($urandom());
  endtask

  // Flip bits of one copy for the cycle after the current posedge, released before the next edge.
  task automatic upset(input int which, input logic [WIDTH-1:0] mask);
    int edges_before;
    logic [WIDTH-1:0] q_before;
    @(posedge clk);
    #1;
    edges_before = mismatch_edges;
    q_before = q;
    upset_window = 1'b1;
    case (which)
      0: begin
        flip_value = dut.copy_a_reg ^ mask;
        force dut.copy_a_reg = flip_value;
      end
      1: begin
        flip_value = dut.copy_b_reg ^ mask;
        force dut.copy_b_reg = flip_value;
      end
      default: begin
        flip_value = dut.copy_c_reg ^ mask;
        force dut.copy_c_reg = flip_value;
      end
    endcase
    #1;
    if (mismatch !== 1'b1) fail($sformatf("copy %0d mask %h flipped but mismatch=%b", which, mask, mismatch));
    if (q !== q_before) fail($sformatf("copy %0d flipped and q moved to %h", which, q));
    case (which)
      0: release dut.copy_a_reg;
      1: release dut.copy_b_reg;
      default: release dut.copy_c_reg;
    endcase
    @(negedge clk);
    if (mismatch !== 1'b1) fail($sformatf("copy %0d upset did not hold until the edge", which));
    if (q !== model_q) fail($sformatf("during upset q=%h, expected %h", q, model_q));
    drive_random();
    @(posedge clk);
    upset_window = 1'b0;
    #1;
    if (q_changes != 0) fail($sformatf("q changed %0d times during the upset", q_changes));
    q_changes = 0;
    if (mismatch_edges != edges_before + 1) begin
      fail($sformatf("mismatch seen at %0d edges, expected 1", mismatch_edges - edges_before));
    end
    if (dut.copy_a_reg !== model_q || dut.copy_b_reg !== model_q || dut.copy_c_reg !== model_q) begin
      fail($sformatf("copy %0d not repaired: %h %h %h, expected %h", which, dut.copy_a_reg,
                     dut.copy_b_reg, dut.copy_c_reg, model_q));
    end
    check_quiet("after repair");
    upsets++;
  endtask

  initial begin
    logic [WIDTH-1:0] mask;
    repeat (3) @(posedge clk);
    #1;
    check_quiet("in reset");
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < CYCLES; i++) begin
      if (i % UPSET_EVERY == UPSET_EVERY - 1) begin
        // Half the upsets hit one bit, the rest any non-empty set of bits of the same copy.
        if ($urandom_range(0, 1) == 0) begin
          mask = WIDTH'(1) << $urandom_range(0, WIDTH - 1);
        end else begin
          mask = WIDTH'($urandom());
          if (mask == '0) mask = '1;
        end
        upset($urandom_range(0, 2), mask);
      end else begin
        @(negedge clk);
        check_quiet("idle");
        drive_random();
      end
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check_quiet("reset again");
    if (upsets == 0) fail("no upset was injected");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_tmr_reg: %0d errors", errors);
    end
    $display("PASS tb_mt_tmr_reg");
    $finish;
  end

endmodule
