// Each count follows reset, clear, saturation and its event cycle by cycle, the twin of the frame
// counter proof
`include "mt_antecedent.svh"

module mt_formal_event_counters_checker #(
    parameter int COUNTERS = 1,
    parameter int COUNT_W  = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        COUNTERS-1:0] event_pulse,
    input logic [        COUNTERS-1:0] clear,
    input logic [COUNT_W*COUNTERS-1:0] count
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  // Inputs and counts of the cycle before
  logic                        reset_before;
  logic [        COUNTERS-1:0] event_before;
  logic [        COUNTERS-1:0] clear_before;
  logic [COUNT_W*COUNTERS-1:0] count_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
    reset_before <= !rst_n;
    event_before <= event_pulse;
    clear_before <= clear;
    count_before <= count;
  end

  // Expected counts: a clear wins over an event, and a full count stays full
  logic [COUNT_W*COUNTERS-1:0] count_expected;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (reset_before || clear_before[counter]) begin
        count_expected[counter*COUNT_W+:COUNT_W] = '0;
      end else if (count_before[counter*COUNT_W+:COUNT_W] == COUNT_MAX) begin
        count_expected[counter*COUNT_W+:COUNT_W] = COUNT_MAX;
      end else if (event_before[counter]) begin
        count_expected[counter*COUNT_W+:COUNT_W] = count_before[counter*COUNT_W+:COUNT_W] + 1'b1;
      end else begin
        count_expected[counter*COUNT_W+:COUNT_W] = count_before[counter*COUNT_W+:COUNT_W];
      end
    end
  end

  // The first reset is taken as sampled, so the cycle that samples it is the last one left out
  `MT_ANTECEDENT(mt_formal_event_counters_checker, a_count_rule, clk, 1'b0, reset_seen)
  a_count_rule :
  assert property (@(posedge clk) reset_seen |-> count == count_expected)
  else $error("counts %h where reset, clear, saturation and events give %h", $sampled(count),
              $sampled(count_expected));

endmodule

bind mt_event_counters mt_formal_event_counters_checker #(
    .COUNTERS(COUNTERS),
    .COUNT_W (COUNT_W)
) u_mt_formal_event_counters_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_pulse(event_pulse),
    .clear      (clear),
    .count      (count)
);
