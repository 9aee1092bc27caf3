// Block testbench of mt_event_counters at the frame counters' width
`include "mt_defs.vh"

module tb_mt_event_counters;

  localparam int COUNTERS = `MT_FRAME_COUNTERS;
  localparam int COUNT_W = `MT_FRAME_COUNTER_W;
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int RANDOM_CYCLES = 20000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [        COUNTERS-1:0] event_pulse = '0;
  logic [        COUNTERS-1:0] clear = '0;
  wire  [COUNT_W*COUNTERS-1:0] count;
  wire                         upset;

  mt_event_counters #(
      .COUNTERS(COUNTERS),
      .COUNT_W (COUNT_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(event_pulse),
      .clear      (clear),
      .count      (count),
      .upset      (upset)
  );

  always #5 clk = ~clk;

  int model[COUNTERS];
  int errors = 0;
  int events = 0;
  int clears = 0;
  int clears_with_event = 0;
  int saturated_events = 0;

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_event_counters: %s (t=%0t)", msg, $time);
  endtask

  // The model takes the inputs of the cycle at its closing edge, a clear first
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < COUNTERS; i++) model[i] <= 0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (clear[i]) begin
          model[i] <= 0;
          clears++;
          if (event_pulse[i]) clears_with_event++;
        end else if (event_pulse[i]) begin
          events++;
          if (model[i] == COUNT_MAX) saturated_events++;
          else model[i] <= model[i] + 1;
        end
      end
    end
  end

  // Every count against the model, and no upset without a flip
  logic flipping = 1'b0;

  always @(negedge clk) begin
    for (int i = 0; i < COUNTERS; i++) begin
      if (count[COUNT_W*i+:COUNT_W] !== COUNT_W'(model[i]))
        fail($sformatf("counter %0d is %0d, expected %0d", i, count[COUNT_W*i+:COUNT_W], model[i]));
    end
    if (upset !== flipping) fail($sformatf("upset %b", upset));
  end

  function automatic int value(input int i);
    return int'(count[COUNT_W*i+:COUNT_W]);
  endfunction

  task automatic cycle_with(input logic [COUNTERS-1:0] pulses, input logic [COUNTERS-1:0] clears);
    event_pulse = pulses;
    clear = clears;
    @(negedge clk);
    event_pulse = '0;
    clear = '0;
  endtask

  task automatic clear_all();
    cycle_with('0, '1);
    for (int i = 0; i < COUNTERS; i++)
      if (value(i) != 0) fail($sformatf("counter %0d not cleared", i));
  endtask

  // An event every cycle up to the top and past it
  task automatic test_saturation();
    clear_all();
    event_pulse = '1;
    repeat (COUNT_MAX - 1) @(negedge clk);
    event_pulse = '0;
    for (int i = 0; i < COUNTERS; i++) if (value(i) != COUNT_MAX - 1) fail("not at 65,534");
    cycle_with('1, '0);
    for (int i = 0; i < COUNTERS; i++) if (value(i) != COUNT_MAX) fail("not at 65,535");
    event_pulse = '1;
    repeat (100) @(negedge clk);
    event_pulse = '0;
    for (int i = 0; i < COUNTERS; i++) if (value(i) != COUNT_MAX) fail("moved past 65,535");
  endtask

  // A clear wins over an event in its own cycle, and an event alone counts from the next cycle
  task automatic test_clear_with_event();
    for (int i = 0; i < COUNTERS; i++) begin
      cycle_with('1, '0);
      cycle_with('1, COUNTERS'(1) << i);
      for (int j = 0; j < COUNTERS; j++) begin
        if (j == i && value(j) != 0) fail($sformatf("counter %0d kept an event with its clear", j));
        if (j != i && value(j) == 0) fail($sformatf("counter %0d cleared by bit %0d", j, i));
      end
      cycle_with(COUNTERS'(1) << i, '0);
      if (value(i) != 1) fail($sformatf("counter %0d not at 1 after its first event", i));
    end
  endtask

  // Each clear bit alone, with every counter at the top before it
  task automatic test_each_clear();
    for (int i = 0; i < COUNTERS; i++) begin
      event_pulse = '1;
      repeat (COUNT_MAX) @(negedge clk);
      event_pulse = '0;
      cycle_with('0, COUNTERS'(1) << i);
      for (int j = 0; j < COUNTERS; j++) begin
        if (j == i && value(j) != 0) fail($sformatf("clear bit %0d left its counter", i));
        if (j != i && value(j) != COUNT_MAX)
          fail($sformatf("clear bit %0d moved counter %0d", i, j));
      end
    end
  endtask

  // One copy of a count flipped: corrected in a cycle, flagged, never seen at the outputs
  logic [COUNT_W-1:0] flipped;

  task automatic test_flip(input int i, input int bit_index);
    @(posedge clk);
    #1;
    flipping = 1'b1;
    case (i)
      0: begin
        flipped = dut.g_counter[0].u_count.copy_a_reg ^ (COUNT_W'(1) << bit_index);
        force dut.g_counter[0].u_count.copy_a_reg = flipped;
      end
      default: begin
        flipped = dut.g_counter[COUNTERS-1].u_count.copy_c_reg ^ (COUNT_W'(1) << bit_index);
        force dut.g_counter[COUNTERS-1].u_count.copy_c_reg = flipped;
      end
    endcase
    #1;
    case (i)
      0: release dut.g_counter[0].u_count.copy_a_reg;
      default: release dut.g_counter[COUNTERS-1].u_count.copy_c_reg;
    endcase
    @(negedge clk);
    @(posedge clk);
    #1;
    flipping = 1'b0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int i = 0; i < COUNTERS; i++) if (value(i) != 0) fail("not zero after reset");

    test_saturation();
    test_each_clear();
    test_clear_with_event();
    test_flip(0, 3);
    test_flip(1, COUNT_W - 1);

    // Random events, with rare clears, some of them in the cycle of an event
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      for (int i = 0; i < COUNTERS; i++) begin
        event_pulse[i] = $urandom_range(0, 1);
        clear[i] = $urandom_range(0, 499) == 0;
      end
      @(negedge clk);
    end
    event_pulse = '0;
    clear = '0;
    @(negedge clk);

    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    for (int i = 0; i < COUNTERS; i++) if (value(i) != 0) fail("not zero after a second reset");

    if (saturated_events == 0 || clears_with_event < COUNTERS) fail("cases not reached");
    $display("tb_mt_event_counters: %0d events, %0d at the top, %0d clears, %0d with an event",
             events, saturated_events, clears, clears_with_event);
    if (errors != 0) $fatal(1, "FAIL tb_mt_event_counters: %0d errors", errors);
    $display("PASS tb_mt_event_counters");
    $finish;
  end

endmodule
