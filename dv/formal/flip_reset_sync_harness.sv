// One flip of any flop of mt_reset_sync, or chains that sample the release an edge apart, against a
// fault-free copy
module flip_reset_sync_harness (
    input logic clk,
    input logic rst_n_async,
    input logic fault_a_meta,
    input logic fault_a_sync,
    input logic fault_a_first,
    input logic fault_a_second,
    input logic fault_b_meta,
    input logic fault_b_sync,
    input logic fault_b_first,
    input logic fault_b_second,
    input logic fault_c_meta,
    input logic fault_c_sync,
    input logic fault_c_first,
    input logic fault_c_second,
    input logic late_a,
    input logic late_b,
    input logic late_c
);

  localparam int FLOPS = 12;

  logic             clean_rst_n;
  logic             flipped_rst_n;
  logic             clean_mismatch;
  logic             flipped_mismatch;
  logic             started;
  logic [FLOPS-1:0] flip_bits;
  logic             flip_now;
  logic             flip_done;
  logic             meta_flip;
  logic             sync_flip;
  logic             first_flip;
  logic             second_flip;
  logic             first_high;
  logic [      2:0] late_now;
  logic             spread_now;
  logic             spread_done;
  logic [      1:0] late_count;
  logic             previous_rst_n;
  logic             earlier_rst_n;
  logic             previous_clean_rst_n;
  logic             earlier_clean_rst_n;
  logic             settled;
  logic             meta_held;
  logic             meta_shown;
  logic             sync_held;
  logic             first_held;
  logic             first_passed;
  logic             second_held;
  logic             expect_mismatch;

  mt_reset_sync u_clean (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (clean_rst_n),
      .mismatch   (clean_mismatch)
  );

  mt_reset_sync_flip u_flipped (
      .clk           (clk),
      .fault_a_meta  (fault_a_meta | late_now[0]),
      .fault_a_sync  (fault_a_sync),
      .fault_a_first (fault_a_first),
      .fault_a_second(fault_a_second),
      .fault_b_meta  (fault_b_meta | late_now[1]),
      .fault_b_sync  (fault_b_sync),
      .fault_b_first (fault_b_first),
      .fault_b_second(fault_b_second),
      .fault_c_meta  (fault_c_meta | late_now[2]),
      .fault_c_sync  (fault_c_sync),
      .fault_c_first (fault_c_first),
      .fault_c_second(fault_c_second),
      .rst_n_async   (rst_n_async),
      .rst_n_sync    (flipped_rst_n),
      .mismatch      (flipped_mismatch)
  );

  // Flips
  assign flip_bits = {
    fault_a_meta,
    fault_a_sync,
    fault_a_first,
    fault_a_second,
    fault_b_meta,
    fault_b_sync,
    fault_b_first,
    fault_b_second,
    fault_c_meta,
    fault_c_sync,
    fault_c_first,
    fault_c_second
  };
  assign flip_now = |flip_bits;
  assign meta_flip = rst_n_async && (fault_a_meta || fault_b_meta || fault_c_meta);
  assign sync_flip = rst_n_async && (fault_a_sync || fault_b_sync || fault_c_sync);
  assign first_flip = rst_n_async && (fault_a_first || fault_b_first || fault_c_first);
  assign second_flip = rst_n_async && (fault_a_second || fault_b_second || fault_c_second);

  // A late chain keeps its first flop clear over the first edge that samples rst_n_async high
  assign first_high = rst_n_async && !previous_rst_n;
  assign late_now = {late_c, late_b, late_a} & {3{first_high}};
  assign spread_now = |late_now;

  // Expected mismatch. A flip loaded at an edge is held in the next cycle, a first chain flop's
  // reaches the chain compare a cycle later, and a first settle flop's is passed to the second
  // stage. The chains are compared only from the third cycle after the fault-free release.
  assign settled = clean_rst_n && previous_clean_rst_n && earlier_clean_rst_n;
  assign expect_mismatch = rst_n_async &&
      (((sync_held || meta_shown) && settled) || first_held || first_passed || second_held);

  initial started = 1'b0;
  initial flip_done = 1'b0;
  initial spread_done = 1'b0;
  initial late_count = 2'd0;
  initial previous_rst_n = 1'b0;
  initial earlier_rst_n = 1'b0;
  initial previous_clean_rst_n = 1'b0;
  initial earlier_clean_rst_n = 1'b0;
  initial meta_held = 1'b0;
  initial meta_shown = 1'b0;
  initial sync_held = 1'b0;
  initial first_held = 1'b0;
  initial first_passed = 1'b0;
  initial second_held = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    flip_done <= flip_done | flip_now;
    spread_done <= spread_done | spread_now;
    if (!rst_n_async) late_count <= 2'd0;
    else if (first_high) late_count <= 2'(late_a) + 2'(late_b) + 2'(late_c);
    previous_rst_n <= rst_n_async;
    earlier_rst_n <= previous_rst_n;
    previous_clean_rst_n <= clean_rst_n;
    earlier_clean_rst_n <= previous_clean_rst_n;
    meta_held <= meta_flip;
    meta_shown <= meta_held && rst_n_async;
    sync_held <= sync_flip;
    first_held <= first_flip;
    first_passed <= first_held && rst_n_async;
    second_held <= second_flip;
  end

  // One flipped flop in a run, or chains that release apart, never both
  always @(*) begin
    if (!started) begin
      assume (!rst_n_async);
    end
    assume ((flip_bits & (flip_bits - 1'b1)) == '0);
    if (flip_done) begin
      assume (!flip_now);
      assume (!spread_now);
    end
    if (spread_done || spread_now) begin
      assume (!flip_now);
    end
  end

  always @(posedge clk) begin
    if (started) begin
      // Released on the second edge that samples rst_n_async high
      assert (clean_rst_n == (rst_n_async && previous_rst_n && earlier_rst_n));
      assert (!clean_mismatch);

      // Voted reset unchanged by a flip or one late chain, one cycle late where most chains are
      if (late_count <= 2'd1) begin
        assert (flipped_rst_n == clean_rst_n);
      end else begin
        assert (flipped_rst_n == (clean_rst_n && previous_clean_rst_n));
      end

      // Mismatch in exactly the expected cycles: never from the spread, never from a chain flop
      // in the window, and after it within two cycles of any flip
      assert (flipped_mismatch == expect_mismatch);
    end
  end

endmodule
