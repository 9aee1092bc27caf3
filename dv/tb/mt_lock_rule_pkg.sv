// Search step of a link's lock rule (doc/interface.rst, "Lock and loss"), for
// the reference models of the testbenches. The caller keeps the runs and
// steps them first; this package turns the stepped runs of one crossing of a
// searching link into the quiet count and the lock decision.
package mt_lock_rule_pkg;

  localparam int OFFSETS = 32;
  localparam int QUIET_LOCK = 3;

  // The offset whose run is higher than every other and beside which no run
  // is 2 or more, or -1 when the crossing has none.
  function automatic int quiet_leader(input int run[OFFSETS]);
    int top;
    int leader;
    top = 0;
    leader = -1;
    for (int k = 0; k < OFFSETS; k++) begin
      if (run[k] > top) begin
        top = run[k];
        leader = k;
      end else if (run[k] == top) begin
        leader = -1;
      end
    end
    if (leader < 0) return -1;
    for (int k = 0; k < OFFSETS; k++) if (k != leader && run[k] >= 2) return -1;
    return leader;
  endfunction

  // One crossing of a searching link. quiet counts the quiet crossings in a
  // row led by quiet_leader; a crossing that is not counted is not quiet.
  // Returns the offset the link locks to, with the quiet count cleared, or -1.
  function automatic int search_step(inout int quiet, inout int quiet_by, input int run[OFFSETS],
                                     input bit counted, input int lock_n);
    int leader;
    leader = counted ? quiet_leader(run) : -1;
    if (leader < 0) quiet = 0;
    else if (quiet > 0 && leader == quiet_by) quiet = quiet < QUIET_LOCK ? quiet + 1 : QUIET_LOCK;
    else quiet = 1;
    quiet_by = leader;
    if (quiet == QUIET_LOCK && run[leader] >= lock_n) begin
      quiet = 0;
      return leader;
    end
    return -1;
  endfunction

endpackage
