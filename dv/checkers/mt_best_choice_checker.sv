// Invariants of the best-choice sorter

`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_best_choice_checker (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                       `MT_L:0] tok_valid,
    input logic [    `MT_CELLS*`MT_ENERGY_W-1:0] energy,
    input logic [      `MT_CELLS*`MT_ADDR_W-1:0] rank_bank,
    input logic [     `MT_CELLS*`MT_ECODE_W-1:0] code_bank,
    input logic [`MT_BC_N_MAX*`MT_BC_PAIR_W-1:0] bc_payload
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int CELLS = `MT_CELLS;
  localparam int ENERGY_W = `MT_ENERGY_W;
  localparam int RANK_W = `MT_ADDR_W;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int PAIRS = `MT_BC_N_MAX;
  localparam int PAIR_W = `MT_BC_PAIR_W;
  localparam int POS_IN = `MT_TP_ENERGY;
  localparam int POS_SELECT = `MT_TP_BC_SELECT;
  localparam int POS_OUT = `MT_TP_SEL_PAYLOAD;
  localparam int LATENCY = POS_OUT - POS_IN;
  localparam int WINDOW = `MT_SLOT_CYCLES - 1;

  typedef logic [CELLS*ENERGY_W-1:0] energies_t;
  typedef logic [PAIRS*PAIR_W-1:0] pairs_t;

  // Code of the specification's rule, saturating above exponent 15
  function automatic logic [ECODE_W-1:0] code_of(input logic [ENERGY_W-1:0] value);
    int lead = 0;
    if (value < 8) return ECODE_W'(value);
    for (int b = 0; b < ENERGY_W; b++) if (value[b]) lead = b;
    if (lead - 2 > 15) return '1;
    return ECODE_W'(((lead - 2) << 3) | ((int'(value) >> (lead - 3)) & 7));
  endfunction

  function automatic bit beats(input energies_t energies, input int a, input int b);
    logic [ENERGY_W-1:0] energy_a;
    logic [ENERGY_W-1:0] energy_b;
    energy_a = energies[a*ENERGY_W+:ENERGY_W];
    energy_b = energies[b*ENERGY_W+:ENERGY_W];
    return energy_a > energy_b || (energy_a == energy_b && a < b);
  endfunction

  // Every rank from 0 to 47 held by exactly one cell
  function automatic bit ranks_permutation(input logic [CELLS*RANK_W-1:0] ranks);
    bit seen[CELLS];
    for (int r = 0; r < CELLS; r++) seen[r] = 1'b0;
    for (int i = 0; i < CELLS; i++) begin
      int rank = int'(ranks[i*RANK_W+:RANK_W]);
      if (rank >= CELLS || seen[rank]) return 1'b0;
      seen[rank] = 1'b1;
    end
    return 1'b1;
  endfunction

  // A lower rank never carries a smaller code, because the code rises with the energy
  function automatic bit codes_follow_ranks(input logic [CELLS*RANK_W-1:0] ranks,
                                            input logic [CELLS*ECODE_W-1:0] codes);
    for (int i = 0; i < CELLS; i++) begin
      for (int j = 0; j < CELLS; j++) begin
        if (ranks[i*RANK_W+:RANK_W] < ranks[j*RANK_W+:RANK_W] &&
            codes[i*ECODE_W+:ECODE_W] < codes[j*ECODE_W+:ECODE_W]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // The pairs name 16 distinct cells, each beating the next, the last beating every cell not
  // named, each with the code of its own energy
  function automatic bit pairs_sorted(input energies_t energies, input pairs_t pairs);
    bit named  [CELLS];
    int address[PAIRS];
    for (int i = 0; i < CELLS; i++) named[i] = 1'b0;
    for (int r = 0; r < PAIRS; r++) begin
      address[r] = int'(pairs[r*PAIR_W+:RANK_W]);
      if (address[r] >= CELLS || named[address[r]]) return 1'b0;
      named[address[r]] = 1'b1;
      if (pairs[r*PAIR_W+RANK_W+:ECODE_W] != code_of(energies[address[r]*ENERGY_W+:ENERGY_W])) begin
        return 1'b0;
      end
      if (r > 0 && !beats(energies, address[r-1], address[r])) return 1'b0;
    end
    for (int i = 0; i < CELLS; i++) begin
      if (!named[i] && !beats(energies, address[PAIRS-1], i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One token at most in the issue, compare and count positions
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      tok_valid[POS_IN+WINDOW:POS_IN]
  ))
  else $error("two tokens in the sorter's issue positions");

  // Rank bank
  `MT_ANTECEDENT(mt_best_choice_checker, a_rank_permutation, clk, !rst_n || !reset_seen,
                 tok_valid[POS_SELECT])
  a_rank_permutation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_SELECT] |-> ranks_permutation(
      rank_bank
  ))
  else $error("ranks are not a permutation of 0 to 47");

  `MT_ANTECEDENT(mt_best_choice_checker, a_rank_codes, clk, !rst_n || !reset_seen,
                 tok_valid[POS_SELECT])
  a_rank_codes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_SELECT] |-> codes_follow_ranks(
      rank_bank, code_bank
  ))
  else $error("a lower rank holds a smaller code");

  // Pairs at position 58 and for the slot after
  `MT_ANTECEDENT(mt_best_choice_checker, a_pairs_known, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_pairs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> !$isunknown(
      bc_payload
  ))
  else $error("best-choice pairs unknown at position 58");

  `MT_ANTECEDENT(mt_best_choice_checker, a_pairs_sorted, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_pairs_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> pairs_sorted(
      $past(energy, LATENCY), bc_payload
  ))
  else $error("best-choice pairs are not the top 16 of the crossing's energies");

  `MT_ANTECEDENT(mt_best_choice_checker, a_pairs_stable, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_pairs_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |=> $stable(
      bc_payload
  ) [* WINDOW])
  else $error("best-choice pairs changed within the slot");

  `MT_ANTECEDENT(mt_best_choice_checker, a_pairs_change, clk, !rst_n || !reset_seen, $past(rst_n)
                 && $changed(bc_payload))
  a_pairs_change :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && $changed(
      bc_payload
  ) |-> tok_valid[POS_OUT])
  else $error("best-choice pairs changed away from position 58");

endmodule

bind mt_best_choice mt_best_choice_checker u_mt_best_choice_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .tok_valid (tok_valid),
    .energy    (energy),
    .rank_bank (rank_bank),
    .code_bank (code_bank),
    .bc_payload(bc_payload)
);
