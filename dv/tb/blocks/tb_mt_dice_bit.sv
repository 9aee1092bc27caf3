// Self-checking test of mt_dice_bit: random writes, single-copy upsets by force/release.
module tb_mt_dice_bit;

  localparam int CYCLES = 4000;
  localparam int UPSET_EVERY = 7;
  localparam bit RESET_VALUE = 1'b1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic we = 1'b0;
  logic d = 1'b0;
  logic flip_value;
  wire  q;
  wire  mismatch;

  logic model_q;
  logic upset_window = 1'b0;
  int   q_changes = 0;
  int   mismatch_edges = 0;
  int   upsets = 0;
  int   errors = 0;

  mt_dice_bit #(
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .we(we),
      .d(d),
      .q(q),
      .mismatch(mismatch)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_q <= RESET_VALUE;
    end else if (we) begin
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
    $error("tb_mt_dice_bit: %s (t=%0t)", msg, $time);
  endtask

  task automatic check_quiet(input string where);
    if (q !== model_q) fail($sformatf("%s: q=%b, expected %b", where, q, model_q));
    if (mismatch !== 1'b0) fail($sformatf("%s: mismatch=%b, expected 0", where, mismatch));
  endtask

  // Flip one copy for the cycle after the current posedge, released before the next edge.
  task automatic upset(input int which);
    int edges_before;
    logic q_before;
    @(posedge clk);
    #1;
    edges_before = mismatch_edges;
    q_before = q;
    upset_window = 1'b1;
    case (which)
      0: begin
        flip_value = ~dut.copy_a_reg;
        force dut.copy_a_reg = flip_value;
      end
      1: begin
        flip_value = ~dut.copy_b_reg;
        force dut.copy_b_reg = flip_value;
      end
      default: begin
        flip_value = ~dut.copy_c_reg;
        force dut.copy_c_reg = flip_value;
      end
    endcase
    #1;
    if (mismatch !== 1'b1) fail($sformatf("copy %0d flipped but mismatch=%b", which, mismatch));
    if (q !== q_before) fail($sformatf("copy %0d flipped and q moved to %b", which, q));
    case (which)
      0: release dut.copy_a_reg;
      1: release dut.copy_b_reg;
      default: release dut.copy_c_reg;
    endcase
    @(negedge clk);
    if (mismatch !== 1'b1) fail($sformatf("copy %0d upset did not hold until the edge", which));
    if (q !== model_q) fail($sformatf("during upset q=%b, expected %b", q, model_q));
    we = ($urandom_range(0, 3) == 0);
    d = 1'($urandom_range(0, 1));
    @(posedge clk);
    upset_window = 1'b0;
    #1;
    if (q_changes != 0) fail($sformatf("q changed %0d times during the upset", q_changes));
    q_changes = 0;
    if (mismatch_edges != edges_before + 1) begin
      fail($sformatf("mismatch seen at %0d edges, expected 1", mismatch_edges - edges_before));
    end
    if (dut.copy_a_reg !== model_q || dut.copy_b_reg !== model_q || dut.copy_c_reg !== model_q) begin
      fail($sformatf("copy %0d not repaired: %b%b%b, expected %b", which, dut.copy_a_reg,
                     dut.copy_b_reg, dut.copy_c_reg, model_q));
    end
    check_quiet("after repair");
    upsets++;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1;
    check_quiet("in reset");
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < CYCLES; i++) begin
      if (i % UPSET_EVERY == UPSET_EVERY - 1) begin
        upset($urandom_range(0, 2));
      end else begin
        @(negedge clk);
        check_quiet("idle");
        we = ($urandom_range(0, 3) == 0);
        d = 1'($urandom_range(0, 1));
      end
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check_quiet("reset again");
    if (upsets == 0) fail("no upset was injected");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_dice_bit: %0d errors", errors);
    end
    $display("PASS tb_mt_dice_bit");
    $finish;
  end

endmodule
