// Antecedent covers of the bound checkers
`ifndef MT_ANTECEDENT_SVH
`define MT_ANTECEDENT_SVH

// Counts the cycles in which the antecedent of assertion NAME holds, with the
// assertion's own clock and disable condition, and prints the count at the end
// of the run as "antecedent CHECKER.NAME COUNT". dv/coverage/antecedents.py
// adds the counts of every instance and run. Verilator left every count at
// zero, because it does not run a cover's action outside a coverage build, so
// its builds leave the covers out rather than print counts that mean nothing.
`ifdef VERILATOR
`define MT_ANTECEDENT(CHECKER, NAME, CLOCK, DISABLE, EXPR)
`else
`define MT_ANTECEDENT(CHECKER, NAME, CLOCK, DISABLE, EXPR) \
  int unsigned NAME``_hits = 0; \
  c_``NAME : cover property (@(posedge CLOCK) disable iff (DISABLE) EXPR) NAME``_hits++; \
  final $display("antecedent %s.%s %0d", `"CHECKER`", `"NAME`", NAME``_hits);
`endif

`endif
