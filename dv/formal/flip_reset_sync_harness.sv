// One flip in one chain flop of mt_reset_sync neither asserts nor releases the voted reset
module flip_reset_sync_harness (
    input logic clk,
    input logic rst_n_async,
    input logic fault_a_meta,
    input logic fault_a_sync,
    input logic fault_b_meta,
    input logic fault_b_sync,
    input logic fault_c_meta,
    input logic fault_c_sync
);

  logic       clean_rst_n;
  logic       flipped_rst_n;
  logic       clean_mismatch;
  logic       flipped_mismatch;
  logic       flip_done;
  logic       started;
  logic       flip_now;
  logic [5:0] flip_bits;

  mt_reset_sync u_clean (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (clean_rst_n),
      .mismatch   (clean_mismatch)
  );

  mt_reset_sync_flip u_flipped (
      .clk         (clk),
      .fault_a_meta(fault_a_meta),
      .fault_a_sync(fault_a_sync),
      .fault_b_meta(fault_b_meta),
      .fault_b_sync(fault_b_sync),
      .fault_c_meta(fault_c_meta),
      .fault_c_sync(fault_c_sync),
      .rst_n_async (rst_n_async),
      .rst_n_sync  (flipped_rst_n),
      .mismatch    (flipped_mismatch)
  );

  // One flipped flop, once per run
  assign flip_bits = {
    fault_a_meta, fault_a_sync, fault_b_meta, fault_b_sync, fault_c_meta, fault_c_sync
  };
  assign flip_now = |flip_bits;

  initial started = 1'b0;
  initial flip_done = 1'b0;

  always @(posedge clk) begin
    started   <= 1'b1;
    flip_done <= flip_done | flip_now;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n_async);
    end
    assume ((flip_bits & (flip_bits - 1'b1)) == '0);
    if (flip_done) begin
      assume (!flip_now);
    end
  end

  // Voted reset unchanged, in and out of reset
  always @(posedge clk) begin
    if (started) begin
      assert (flipped_rst_n == clean_rst_n);
    end
  end

endmodule
