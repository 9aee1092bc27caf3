// One frame per crossing: each token reaches position L exactly L cycles after it starts
`include "mt_defs.vh"

module time_base_harness (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_link_strobe,
    input logic [                `MT_FCMD_W-1:0] s_fast_cmd,
    input logic [                           3:0] cfg_tag_offset,
    input logic [              `MT_IN_LINKS-1:0] link_deliver,
    input logic [`MT_IN_LINKS*`MT_TAG_W-1:0]     link_tag,
    input logic [              `MT_IN_LINKS-1:0] link_error,
    input logic                                  commit_fire
);

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;

  logic [          L:0] tok_valid;
  logic [          L:0] tok_commit;
  logic                 tok_crossing_reset;
  logic [`MT_CNUM_W-1:0] cnum_next;
  logic                 align_restart;
  logic                 pack_strobe_err;
  logic                 pack_link_err;
  logic                 pack_train;
  logic [`MT_CNUM_W-1:0] crossing_number;
  logic [          3:0] phase;
  logic                 phase_locked;
  logic [`MT_ORBIT_W-1:0] orbit_count;
  logic                 ev_strobe_err;
  logic                 ev_fcmd_invalid;
  logic                 ev_off_wrap;
  logic                 ev_tag_mismatch;
  logic                 upset;

  mt_time_base u_time_base (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_link_strobe     (s_link_strobe),
      .s_fast_cmd        (s_fast_cmd),
      .cfg_tag_offset    (cfg_tag_offset),
      .link_deliver      (link_deliver),
      .link_tag          (link_tag),
      .link_error        (link_error),
      .commit_fire       (commit_fire),
      .tok_valid         (tok_valid),
      .tok_commit        (tok_commit),
      .tok_crossing_reset(tok_crossing_reset),
      .cnum_next         (cnum_next),
      .align_restart     (align_restart),
      .pack_strobe_err   (pack_strobe_err),
      .pack_link_err     (pack_link_err),
      .pack_train        (pack_train),
      .crossing_number   (crossing_number),
      .phase             (phase),
      .phase_locked      (phase_locked),
      .orbit_count       (orbit_count),
      .ev_strobe_err     (ev_strobe_err),
      .ev_fcmd_invalid   (ev_fcmd_invalid),
      .ev_off_wrap       (ev_off_wrap),
      .ev_tag_mismatch   (ev_tag_mismatch),
      .upset             (upset)
  );

  // Token starts of the last L cycles and cycles since the last start
  logic [L-1:0] started_tokens;
  logic [  4:0] since_start;
  logic         started;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_tokens <= '0;
      since_start <= 5'(SLOT);
    end else begin
      started_tokens <= {started_tokens[L-2:0], tok_valid[0]};
      if (tok_valid[0]) begin
        since_start <= 5'd1;
      end else if (since_start != 5'(SLOT)) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (tok_valid[L] == started_tokens[L-1]);
      if (tok_valid[0]) begin
        assert (since_start == 5'(SLOT));
      end
    end
  end

endmodule
