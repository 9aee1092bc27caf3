// One upset-hardened configuration bit: three copies, 2-of-3 majority, each copy refreshed from the vote.
(* keep_hierarchy = "yes" *)
module mt_dice_bit #(
    parameter [0:0] RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire we,
    input  wire d,
    output wire q,
    output wire mismatch
);

  (* keep = "true", dont_touch = "true" *)
  reg  copy_a_reg;
  (* keep = "true", dont_touch = "true" *)
  reg  copy_b_reg;
  (* keep = "true", dont_touch = "true" *)
  reg  copy_c_reg;

  wire vote;
  wire copy_a_next;
  wire copy_b_next;
  wire copy_c_next;

  assign vote = (copy_a_reg & copy_b_reg) | (copy_a_reg & copy_c_reg) | (copy_b_reg & copy_c_reg);
  // Each copy keeps its own next-state gates, so one transient on a shared
  // gate at the clock edge cannot load a wrong value into all three copies.
  assign copy_a_next = we ? d : vote;
  assign copy_b_next = we ? d : vote;
  assign copy_c_next = we ? d : vote;
  assign q = vote;
  assign mismatch = (copy_a_reg ^ copy_b_reg) | (copy_a_reg ^ copy_c_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_a_reg <= RESET_VALUE;
    end else begin
      copy_a_reg <= copy_a_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_b_reg <= RESET_VALUE;
    end else begin
      copy_b_reg <= copy_b_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_c_reg <= RESET_VALUE;
    end else begin
      copy_c_reg <= copy_c_next;
    end
  end

endmodule
