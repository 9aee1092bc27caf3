// One flip in one copy of mt_dice_bit never reaches q
module flip_dice_harness #(
    parameter logic RESET_VALUE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic we,
    input logic d,
    input logic fault_a,
    input logic fault_b,
    input logic fault_c
);

  logic clean_q;
  logic flipped_q;
  logic clean_mismatch;
  logic flipped_mismatch;
  logic flip_done;
  logic started;
  logic flip_now;
  logic [2:0] flip_bits;

  mt_dice_bit #(
      .RESET_VALUE(RESET_VALUE)
  ) u_clean (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (d),
      .q       (clean_q),
      .mismatch(clean_mismatch)
  );

  mt_dice_bit_flip #(
      .RESET_VALUE(RESET_VALUE)
  ) u_flipped (
      .clk     (clk),
      .rst_n   (rst_n),
      .fault_a (fault_a),
      .fault_b (fault_b),
      .fault_c (fault_c),
      .we      (we),
      .d       (d),
      .q       (flipped_q),
      .mismatch(flipped_mismatch)
  );

  // One flipped bit in one copy, once per run
  assign flip_now = |{fault_a, fault_b, fault_c};
  assign flip_bits = {fault_a, fault_b, fault_c};

  initial started = 1'b0;
  initial flip_done = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    flip_done <= flip_done | flip_now;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    assume ((flip_bits & (flip_bits - 1'b1)) == '0);
    if (flip_done) begin
      assume (!flip_now);
    end
  end

  // Voted output unchanged
  always @(posedge clk) begin
    if (started) begin
      assert (flipped_q == clean_q);
    end
  end

endmodule
