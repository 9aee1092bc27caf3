// Self-checking test of mt_reset_sync: asynchronous assertion, release on the 2nd edge that samples
// rst_n_async high, and single-flop upsets by force/release that must never assert rst_n_sync.
module tb_mt_reset_sync;

  localparam int ROUNDS = 300;
  localparam int RELEASE_EDGE = 2;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  wire  rst_n_sync;
  wire  mismatch;

  logic expect_high = 1'b0;
  int   high_edges = 0;
  int   rise_edge = -1;
  int   mismatch_edges = 0;
  int   upsets = 0;
  int   releases = 0;
  int   errors = 0;

  mt_reset_sync dut (
      .clk(clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync(rst_n_sync),
      .mismatch(mismatch)
  );

  always #5 clk = ~clk;

  // Edges that sampled rst_n_async high since it last fell (blocking, so it is counted before the
  // flops update in the same time step).
  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      high_edges = 0;
    end else begin
      high_edges = high_edges + 1;
    end
  end

  always @(posedge rst_n_sync) begin
    rise_edge = high_edges;
  end

  always @(negedge rst_n_sync) begin
    if (expect_high) fail("rst_n_sync asserted while only one flop was upset");
  end

  always @(posedge clk) begin
    if (mismatch === 1'b1) begin
      mismatch_edges <= mismatch_edges + 1;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_reset_sync: %s (t=%0t)", msg, $time);
  endtask

  // Assert at a random point between edges and check it takes effect without a clock edge.
  task automatic assert_reset();
    expect_high = 1'b0;
    @(posedge clk);
    repeat ($urandom_range(1, 8)) #1;
    rst_n_async = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("rst_n_sync did not assert asynchronously");
    if (mismatch !== 1'b0) fail("mismatch in reset");
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  // Release at a random point between edges and check the edge on which rst_n_sync rises.
  task automatic release_reset();
    @(posedge clk);
    repeat ($urandom_range(1, 8)) #1;
    rise_edge = -1;
    rst_n_async = 1'b1;
    repeat (RELEASE_EDGE - 1) begin
      @(posedge clk);
      #1;
      if (rst_n_sync !== 1'b0) fail($sformatf("released early, after edge %0d", high_edges));
    end
    @(posedge clk);
    #1;
    if (rst_n_sync !== 1'b1) fail($sformatf("not released after edge %0d", high_edges));
    if (rise_edge != RELEASE_EDGE) fail($sformatf("released on edge %0d, expected %0d", rise_edge, RELEASE_EDGE));
    if (mismatch !== 1'b0) fail("mismatch after release");
    expect_high = 1'b1;
    releases++;
  endtask

  // Hold one flop low for the cycle after a posedge, released before the next edge.
  task automatic upset(input int chain, input bit last);
    int edges_before;
    @(posedge clk);
    #1;
    edges_before = mismatch_edges;
    case ({chain[1:0], last})
      {2'd0, 1'b1}: force dut.chain_a_sync_reg = 1'b0;
      {2'd1, 1'b1}: force dut.chain_b_sync_reg = 1'b0;
      {2'd2, 1'b1}: force dut.chain_c_sync_reg = 1'b0;
      {2'd0, 1'b0}: force dut.chain_a_meta_reg = 1'b0;
      {2'd1, 1'b0}: force dut.chain_b_meta_reg = 1'b0;
      default:      force dut.chain_c_meta_reg = 1'b0;
    endcase
    #1;
    if (rst_n_sync !== 1'b1) fail($sformatf("chain %0d upset asserted rst_n_sync", chain));
    if (mismatch !== last) fail($sformatf("chain %0d upset (last=%0b): mismatch=%b", chain, last, mismatch));
    @(negedge clk);
    case ({chain[1:0], last})
      {2'd0, 1'b1}: release dut.chain_a_sync_reg;
      {2'd1, 1'b1}: release dut.chain_b_sync_reg;
      {2'd2, 1'b1}: release dut.chain_c_sync_reg;
      {2'd0, 1'b0}: release dut.chain_a_meta_reg;
      {2'd1, 1'b0}: release dut.chain_b_meta_reg;
      default:      release dut.chain_c_meta_reg;
    endcase
    // An upset first flop reaches the last flop one edge later, so it shows one edge later.
    repeat (last ? 1 : 2) @(posedge clk);
    #1;
    if (mismatch_edges != edges_before + 1) begin
      fail($sformatf("mismatch seen at %0d edges, expected 1", mismatch_edges - edges_before));
    end
    if (mismatch !== 1'b0) fail("mismatch stayed high");
    if ({dut.chain_a_meta_reg, dut.chain_b_meta_reg, dut.chain_c_meta_reg,
         dut.chain_a_sync_reg, dut.chain_b_sync_reg, dut.chain_c_sync_reg} !== 6'b111111) begin
      fail($sformatf("chain %0d not repaired", chain));
    end
    if (rst_n_sync !== 1'b1) fail("rst_n_sync low after the upset");
    upsets++;
  endtask

  initial begin
    // Power-up: assert asynchronously before the first edge.
    #1;
    rst_n_async = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("rst_n_sync did not assert at power-up");
    repeat (3) @(posedge clk);
    release_reset();
    for (int i = 0; i < ROUNDS; i++) begin
      repeat ($urandom_range(0, 3)) @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        assert_reset();
        release_reset();
      end else begin
        upset($urandom_range(0, 2), 1'($urandom_range(0, 1)));
      end
    end
    if (upsets == 0 || releases < 2) fail("too few upsets or releases");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_reset_sync: %0d errors", errors);
    end
    $display("PASS tb_mt_reset_sync");
    $finish;
  end

endmodule
