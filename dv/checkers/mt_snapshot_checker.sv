// Invariants of the snapshot buffer
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_snapshot_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       armed,
    input logic       done,
    input logic       triggered,
    input logic       entry_end,
    input logic       entry_hit,
    input logic [3:0] run_post,
    input logic       write_en,
    input logic       read_take,
    input logic       snapshot_arm,
    input logic       snapshot_stop,
    input logic       snapshot_win_read,
    input logic [7:0] snapshot_win_rdata,
    input logic [4:0] snapshot_status
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Entries ended after the trigger entry in this run
  logic [4:0] post_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || snapshot_arm) begin
      post_seen <= '0;
    end else if (entry_end && triggered) begin
      post_seen <= post_seen + 1'b1;
    end
  end

  // No row once the run is done or stopped
  property p_write_armed;
    @(posedge clk) disable iff (!rst_n || !reset_seen) write_en |-> armed && !done;
  endproperty
  `MT_ANTECEDENT(mt_snapshot_checker, a_write_armed, clk, !rst_n || !reset_seen, write_en)
  a_write_armed :
  assert property (p_write_armed)
  else $error("snapshot row written while not armed or done");

  property p_no_write_after_stop;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        armed && snapshot_stop && !snapshot_arm |=> !write_en;
  endproperty
  `MT_ANTECEDENT(mt_snapshot_checker, a_no_write_after_stop, clk, !rst_n || !reset_seen,
                 armed && snapshot_stop && !snapshot_arm)
  a_no_write_after_stop :
  assert property (p_no_write_after_stop)
  else $error("snapshot row written in the cycle after a stop");

  // Exactly run_post entries after the trigger entry
  property p_post_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        entry_end && triggered |-> post_seen < {1'b0, run_post};
  endproperty
  `MT_ANTECEDENT(mt_snapshot_checker, a_post_bound, clk, !rst_n || !reset_seen,
                 entry_end && triggered)
  a_post_bound :
  assert property (p_post_bound)
  else $error("entry written past the post count");

  property p_post_done;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        entry_end && !snapshot_arm && (triggered ? post_seen + 1'b1 == {1'b0, run_post} :
        entry_hit && run_post == 4'd0) |=> done && !armed;
  endproperty
  `MT_ANTECEDENT(
      mt_snapshot_checker, a_post_done, clk, !rst_n || !reset_seen,
      entry_end && !snapshot_arm && (triggered ? post_seen + 1'b1 == {1'b0, run_post} : entry_hit && run_post == 4'd0))
  a_post_done :
  assert property (p_post_done)
  else $error("run not done after the post entries");

  property p_done_only_by_post_or_stop;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !done ##1 done |-> $past(
        snapshot_stop
    ) || $past(
        entry_end
    );
  endproperty
  a_done_only_by_post_or_stop :
  assert property (p_done_only_by_post_or_stop)
  else $error("run done without an entry end or a stop");

  // No window read served while armed
  property p_read_refused;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        snapshot_win_read && armed |-> !read_take ##1
        snapshot_win_rdata == 8'h00 && snapshot_status[`MT_SNAPSHOT_STATUS_READ_REFUSED];
  endproperty
  `MT_ANTECEDENT(mt_snapshot_checker, a_read_refused, clk, !rst_n || !reset_seen,
                 snapshot_win_read && armed)
  a_read_refused :
  assert property (p_read_refused)
  else $error("window read served while armed");

  property p_one_port;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !(write_en && read_take);
  endproperty
  a_one_port :
  assert property (p_one_port)
  else $error("snapshot row write and window read in one cycle");

endmodule

bind mt_snapshot mt_snapshot_checker u_mt_snapshot_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .armed             (armed),
    .done              (done),
    .triggered         (triggered),
    .entry_end         (entry_end),
    .entry_hit         (entry_hit),
    .run_post          (run_post),
    .write_en          (write_en),
    .read_take         (read_take),
    .snapshot_arm      (snapshot_arm),
    .snapshot_stop     (snapshot_stop),
    .snapshot_win_read (snapshot_win_read),
    .snapshot_win_rdata(snapshot_win_rdata),
    .snapshot_status   (snapshot_status)
);
