// Triplicated saturating counters, where a clear wins over an event in the same cycle
`include "mt_defs.vh"

module mt_event_counters #(
    parameter COUNTERS = `MT_COUNTERS,
    parameter COUNT_W  = `MT_COUNTER_W
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [        COUNTERS-1:0] event_pulse,
    input  wire [        COUNTERS-1:0] clear,
    output wire [COUNT_W*COUNTERS-1:0] count,
    output wire                        upset
);

  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  wire [COUNTERS-1:0] counter_mismatch;

  genvar counter_i;
  generate
    for (counter_i = 0; counter_i < COUNTERS; counter_i = counter_i + 1) begin : g_counter
      wire [COUNT_W-1:0] count_reg;
      reg  [COUNT_W-1:0] count_next;

      always @* begin
        if (clear[counter_i]) begin
          count_next = {COUNT_W{1'b0}};
        end else if (event_pulse[counter_i] & (count_reg != COUNT_MAX)) begin
          count_next = count_reg + 1'b1;
        end else begin
          count_next = count_reg;
        end
      end

      mt_tmr_reg #(
          .WIDTH(COUNT_W)
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (1'b1),
          .d       (count_next),
          .q       (count_reg),
          .mismatch(counter_mismatch[counter_i])
      );

      assign count[COUNT_W*counter_i+:COUNT_W] = count_reg;
    end
  endgenerate

  assign upset = |counter_mismatch;

endmodule
