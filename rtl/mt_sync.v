// Two-flop synchronizer for level signals from another clock domain; q follows d two clk edges later.
(* keep_hierarchy = "yes" *)
module mt_sync #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  (* async_reg = "true" *) (* keep = "true" *)
  reg [WIDTH-1:0] meta_reg;
  (* async_reg = "true" *) (* keep = "true" *)
  reg [WIDTH-1:0] sync_reg;

  assign q = sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= RESET_VALUE;
      sync_reg <= RESET_VALUE;
    end else begin
      meta_reg <= d;
      sync_reg <= meta_reg;
    end
  end

endmodule
