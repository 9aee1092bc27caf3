// One flip in one copy of mt_tmr_reg never reaches q
module flip_tmr_harness #(
    parameter int WIDTH = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = 4'b0110
) (
    input logic             clk,
    input logic             rst_n,
    input logic             en,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] fault_a,
    input logic [WIDTH-1:0] fault_b,
    input logic [WIDTH-1:0] fault_c
);

  logic [WIDTH-1:0] clean_q;
  logic [WIDTH-1:0] flipped_q;
  logic             clean_mismatch;
  logic             flipped_mismatch;
  logic             flip_done;
  logic             started;
  logic             flip_now;
  logic [3*WIDTH-1:0] flip_bits;

  mt_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_clean (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .d       (d),
      .q       (clean_q),
      .mismatch(clean_mismatch)
  );

  mt_tmr_reg_flip #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_flipped (
      .clk     (clk),
      .rst_n   (rst_n),
      .fault_a (fault_a),
      .fault_b (fault_b),
      .fault_c (fault_c),
      .en      (en),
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
