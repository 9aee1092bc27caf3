// Self-checking test of mt_reset_sync: release timing, the settle window and single-flop flips.
module tb_mt_reset_sync;

  localparam int ROUNDS = 1000;
  localparam int FLOPS = 12;
  localparam int STAGES = 4;
  localparam int STAGE_META = 0;
  localparam int STAGE_SYNC = 1;
  localparam int STAGE_FIRST = 2;
  localparam int STAGE_SECOND = 3;
  localparam int SETTLE = 2;
  // Cycles a flip can take to show and be repaired
  localparam int FLIP_CYCLES = 4;
  // Each flop must be flipped at least this often after the window, and each chain flop inside it
  localparam int MIN_FLIPS = 20;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  wire  rst_n_sync;
  wire  mismatch;

  // Cycle c starts at the c-th rising edge, and release_cycle is the first one with rst_n_sync high
  int   cycle = 0;
  int   release_cycle = 0;
  bit   in_reset = 1'b1;
  bit   expect_mismatch    [int];

  int   late_flips         [FLOPS];
  int   window_flips       [FLOPS];
  int   late_releases      [    3];
  int   clean_releases = 0;
  int   errors = 0;

  mt_reset_sync dut (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync),
      .mismatch   (mismatch)
  );

  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_reset_sync: %s (cycle %0d, t=%0t)", msg, cycle, $time);
  endtask

  function automatic string flop_name(input int flop);
    string chain_names[3] = '{"a", "b", "c"};
    string stage_names[STAGES] = '{"chain meta", "chain sync", "settle first", "settle second"};
    return $sformatf("%s %s", stage_names[flop%STAGES], chain_names[flop/STAGES]);
  endfunction

  function automatic logic flop_value(input int flop);
    case (flop)
      0: return dut.chain_a_meta_reg;
      1: return dut.chain_a_sync_reg;
      2: return dut.settle_a_first_reg;
      3: return dut.settle_a_second_reg;
      4: return dut.chain_b_meta_reg;
      5: return dut.chain_b_sync_reg;
      6: return dut.settle_b_first_reg;
      7: return dut.settle_b_second_reg;
      8: return dut.chain_c_meta_reg;
      9: return dut.chain_c_sync_reg;
      10: return dut.settle_c_first_reg;
      default: return dut.settle_c_second_reg;
    endcase
  endfunction

  // Forced from a static variable, which holds still while the force is on
  logic flip_value;

  // A released force leaves the flop at the forced value until its next clock edge
  task automatic force_flop(input int flop, input logic value);
    flip_value = value;
    case (flop)
      0: force dut.chain_a_meta_reg = flip_value;
      1: force dut.chain_a_sync_reg = flip_value;
      2: force dut.settle_a_first_reg = flip_value;
      3: force dut.settle_a_second_reg = flip_value;
      4: force dut.chain_b_meta_reg = flip_value;
      5: force dut.chain_b_sync_reg = flip_value;
      6: force dut.settle_b_first_reg = flip_value;
      7: force dut.settle_b_second_reg = flip_value;
      8: force dut.chain_c_meta_reg = flip_value;
      9: force dut.chain_c_sync_reg = flip_value;
      10: force dut.settle_c_first_reg = flip_value;
      default: force dut.settle_c_second_reg = flip_value;
    endcase
  endtask

  task automatic release_flop(input int flop);
    case (flop)
      0: release dut.chain_a_meta_reg;
      1: release dut.chain_a_sync_reg;
      2: release dut.settle_a_first_reg;
      3: release dut.settle_a_second_reg;
      4: release dut.chain_b_meta_reg;
      5: release dut.chain_b_sync_reg;
      6: release dut.settle_b_first_reg;
      7: release dut.settle_b_second_reg;
      8: release dut.chain_c_meta_reg;
      9: release dut.chain_c_sync_reg;
      10: release dut.settle_c_first_reg;
      default: release dut.settle_c_second_reg;
    endcase
  endtask

  function automatic logic [FLOPS-1:0] all_flops();
    logic [FLOPS-1:0] values;
    for (int flop = 0; flop < FLOPS; flop++) values[flop] = flop_value(flop);
    return values;
  endfunction

  // Waits for the next edge and steps past it, so that cycle has been counted
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // A random point between two edges, away from the falling edge at which the outputs are checked
  task automatic between_edges();
    int offset = $urandom_range(1, 7);
    #(offset < 5 ? offset : offset + 1);
  endtask

  // Outputs checked in the middle of every cycle against the release cycle and the expected mismatches
  always @(posedge clk) begin
    cycle = cycle + 1;
  end

  always @(negedge clk) begin
    if (in_reset || cycle < release_cycle) begin
      if (rst_n_sync !== 1'b0) fail("rst_n_sync released early");
    end else if (rst_n_sync !== 1'b1) begin
      fail("rst_n_sync low after release");
    end
    if (mismatch !== 1'(expect_mismatch.exists(cycle))) begin
      fail($sformatf("mismatch %b, expected %b", mismatch, 1'(expect_mismatch.exists(cycle))));
    end
  end

  // Assert between two edges and check that it takes effect at once
  task automatic assert_reset();
    @(posedge clk);
    between_edges();
    rst_n_async = 1'b0;
    in_reset = 1'b1;
    #1;
    if (rst_n_sync !== 1'b0) fail("rst_n_sync did not assert asynchronously");
    if (mismatch !== 1'b0) fail("mismatch in reset");
    if (all_flops() !== '0) fail($sformatf("flops %b not cleared by reset", all_flops()));
    repeat ($urandom_range(1, 4)) @(posedge clk);
  endtask

  // Release between two edges and return in the cycle before release. A late chain keeps its first
  // flop low over the first edge that samples rst_n_async high, the way a chain that sampled the
  // rising edge one clock later would.
  task automatic release_reset(input int late_chain);
    @(posedge clk);
    between_edges();
    rst_n_async = 1'b1;
    release_cycle = cycle + 2;
    in_reset = 1'b0;
    if (late_chain >= 0) force_flop(late_chain * STAGES + STAGE_META, 1'b0);
    next_cycle();
    if (late_chain >= 0) release_flop(late_chain * STAGES + STAGE_META);
  endtask

  // The late chain must really have disagreed in the first cycle after release
  task automatic check_late(input int late_chain);
    next_cycle();
    if (flop_value(late_chain * STAGES + STAGE_SYNC) !== 1'b0)
      fail("late chain released with the others");
    if (dut.chain_mismatch !== 1'b1) fail("late chain raised no chain mismatch");
    late_releases[late_chain]++;
  endtask

  // Flip one flop for the current cycle, and list the cycles its mismatch must show in. A chain flop
  // shows only once the window is over, the first flop of a chain one cycle late.
  task automatic flip(input int flop);
    int stage = flop % STAGES;
    int shown;
    logic [FLOPS-1:0] start_values;
    start_values = all_flops();
    shown = (stage == STAGE_META) ? cycle + 1 : cycle;
    case (stage)
      STAGE_META, STAGE_SYNC: begin
        if (shown >= release_cycle + SETTLE) begin
          expect_mismatch[shown] = 1'b1;
          late_flips[flop]++;
        end else begin
          window_flips[flop]++;
        end
      end
      STAGE_FIRST: begin
        expect_mismatch[cycle]   = 1'b1;
        expect_mismatch[cycle+1] = 1'b1;
        if (cycle >= release_cycle + SETTLE) late_flips[flop]++;
        else window_flips[flop]++;
      end
      default: begin
        expect_mismatch[cycle] = 1'b1;
        if (cycle >= release_cycle + SETTLE) late_flips[flop]++;
        else window_flips[flop]++;
      end
    endcase
    force_flop(flop, ~flop_value(flop));
    @(negedge clk);
    release_flop(flop);
    repeat (FLIP_CYCLES) next_cycle();
    if (!in_reset && cycle >= release_cycle + SETTLE && all_flops() !== '1) begin
      fail($sformatf(
           "%s flipped from %b: flops %b not repaired", flop_name(flop), start_values, all_flops()
           ));
    end
  endtask

  initial begin
    int late_chain;
    int start;
    int flip_cycle;
    int later_flips;

    for (int flop = 0; flop < FLOPS; flop++) begin
      late_flips[flop]   = 0;
      window_flips[flop] = 0;
    end
    for (int chain = 0; chain < 3; chain++) late_releases[chain] = 0;

    // Power-up: asserted before the first edge
    #1;
    rst_n_async = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("rst_n_sync did not assert at power-up");
    repeat (3) @(posedge clk);

    for (int round = 0; round < ROUNDS; round++) begin
      late_chain = $urandom_range(0, 1) ? -1 : $urandom_range(0, 2);
      release_reset(late_chain);
      if (late_chain >= 0) check_late(late_chain);
      else clean_releases++;

      // A flip that may fall in the window, from the cycle before release on. After a late chain it
      // waits for a cycle without disagreement, so that the two are not taken for one upset.
      start = (late_chain >= 0) ? release_cycle + 2 : release_cycle - 1;
      flip_cycle = start + $urandom_range(0, SETTLE + 2);
      while (cycle < flip_cycle) next_cycle();
      flip($urandom_range(0, FLOPS - 1));

      // Flips after the window, then the next reset
      later_flips = $urandom_range(0, 3);
      repeat (later_flips) begin
        while (cycle < release_cycle + SETTLE) next_cycle();
        repeat ($urandom_range(0, 3)) next_cycle();
        flip($urandom_range(0, FLOPS - 1));
      end
      repeat ($urandom_range(0, 4)) next_cycle();
      assert_reset();
    end

    release_reset(-1);
    repeat (FLIP_CYCLES) @(posedge clk);

    // Every flop and both kinds of release must have been exercised
    for (int flop = 0; flop < FLOPS; flop++) begin
      if (late_flips[flop] < MIN_FLIPS) begin
        fail($sformatf("%s flipped %0d times after the window", flop_name(flop), late_flips[flop]));
      end
      if (flop % STAGES <= STAGE_SYNC && window_flips[flop] < MIN_FLIPS / 4) begin
        fail($sformatf("%s flipped %0d times in the window", flop_name(flop), window_flips[flop]));
      end
    end
    for (int chain = 0; chain < 3; chain++) begin
      if (late_releases[chain] < MIN_FLIPS)
        fail($sformatf("chain %0d late %0d times", chain, late_releases[chain]));
    end
    if (clean_releases < MIN_FLIPS) fail($sformatf("%0d clean releases", clean_releases));
    $display(
        "tb_mt_reset_sync: %0d clean and %0d late releases, %0d flips after and %0d in the window",
        clean_releases, late_releases.sum(), late_flips.sum(), window_flips.sum());

    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_reset_sync: %0d errors", errors);
    end
    $display("PASS tb_mt_reset_sync");
    $finish;
  end

endmodule
