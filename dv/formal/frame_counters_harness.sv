// The frame counters saturate at 65,535 and a clear wins over an event in the same cycle
`include "mt_defs.vh"

module frame_counters_harness #(
    parameter int COUNTERS = `MT_FRAME_COUNTERS,
    parameter int COUNT_W  = `MT_FRAME_COUNTER_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic [COUNTERS-1:0] event_pulse,
    input logic [COUNTERS-1:0] clear
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [COUNT_W*COUNTERS-1:0] count;
  logic                        upset;

  mt_event_counters #(
      .COUNTERS(COUNTERS),
      .COUNT_W (COUNT_W)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(event_pulse),
      .clear      (clear),
      .count      (count),
      .upset      (upset)
  );

  // Inputs and counts of the cycle before
  logic                        started;
  logic                        reset_before;
  logic [        COUNTERS-1:0] event_before;
  logic [        COUNTERS-1:0] clear_before;
  logic [COUNT_W*COUNTERS-1:0] count_before;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    reset_before <= !rst_n;
    event_before <= event_pulse;
    clear_before <= clear;
    count_before <= count;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Each counter against the rule, one cycle at a time
  always @(*) begin
    if (started) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (reset_before || clear_before[counter]) begin
          assert (count[counter*COUNT_W+:COUNT_W] == '0);
        end else if (count_before[counter*COUNT_W+:COUNT_W] == COUNT_MAX) begin
          assert (count[counter*COUNT_W+:COUNT_W] == COUNT_MAX);
        end else if (event_before[counter]) begin
          assert (count[counter*COUNT_W+:COUNT_W] == count_before[counter*COUNT_W+:COUNT_W] + 1'b1);
        end else begin
          assert (count[counter*COUNT_W+:COUNT_W] == count_before[counter*COUNT_W+:COUNT_W]);
        end
      end
    end
  end

endmodule
