// Invariants of the super-trigger-cell and repeater paths

`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_stc_repeater_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                   `MT_L:0] tok_valid,
    input logic [  `MT_CELLS*`MT_CODE_W-1:0] cell_code,
    input logic [`MT_CELLS*`MT_ENERGY_W-1:0] energy,
    input logic [     `MT_STC_PAYLOAD_W-1:0] stc_payload,
    input logic [     `MT_RAW_PAYLOAD_W-1:0] raw_payload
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
  localparam int GROUPS = `MT_STCS;
  localparam int FIELD_W = `MT_STC_FIELD_W;
  localparam int SCODE_W = `MT_SCODE_W;
  localparam int POS_CELLS = `MT_TP_CELLS;
  localparam int POS_ENERGY = `MT_TP_ENERGY;
  localparam int POS_OUT = `MT_TP_SEL_PAYLOAD;
  localparam int RAW_LATENCY = POS_OUT - POS_CELLS;
  localparam int STC_LATENCY = POS_OUT - POS_ENERGY;
  localparam int WINDOW = `MT_SLOT_CYCLES - 1;

  typedef logic [CELLS*ENERGY_W-1:0] energies_t;
  typedef logic [`MT_STC_PAYLOAD_W-1:0] fields_t;

  // Cell of member p (2 dr + dc) of group k
  function automatic int member_cell(input int group, input int member);
    int plane = group / 4;
    int quadrant = group % 4;
    return 16 * plane + 4 * (2 * (quadrant / 2) + member / 2) + 2 * (quadrant % 2) + member % 2;
  endfunction

  // 8-bit code of the specification's rule
  function automatic logic [SCODE_W-1:0] code_of(input int value);
    int lead = 0;
    if (value < 8) return SCODE_W'(value);
    for (int b = 0; b < 31; b++) if ((value >> b) & 1) lead = b;
    return SCODE_W'(((lead - 2) << 3) | ((value >> (lead - 3)) & 7));
  endfunction

  function automatic bit fields_match(input energies_t energies, input fields_t fields);
    for (int group = 0; group < GROUPS; group++) begin
      int sum = 0;
      int best = 0;
      int best_energy = -1;
      for (int member = 0; member < 4; member++) begin
        int value = int'(energies[member_cell(group, member)*ENERGY_W+:ENERGY_W]);
        sum += value;
        if (value > best_energy) begin
          best_energy = value;
          best = member;
        end
      end
      if (fields[group*FIELD_W+:FIELD_W] != {2'(best), code_of(sum)}) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_energy_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      tok_valid[POS_ENERGY+WINDOW:POS_ENERGY]
  ))
  else $error("two tokens while the energies are read");

  // Super-trigger-cell fields at position 58
  `MT_ANTECEDENT(mt_stc_repeater_checker, a_stc_known, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_stc_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> !$isunknown(
      stc_payload
  ))
  else $error("super-trigger-cell fields unknown at position 58");

  `MT_ANTECEDENT(mt_stc_repeater_checker, a_stc_fields, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_stc_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> fields_match(
      $past(energy, STC_LATENCY), stc_payload
  ))
  else $error("super-trigger-cell fields do not match the crossing's energies");

  `MT_ANTECEDENT(mt_stc_repeater_checker, a_stc_stable, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_stc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |=> $stable(
      stc_payload
  ) [* WINDOW])
  else $error("super-trigger-cell fields changed within the slot");

  // Repeater codes at position 58, the aligner's codes of the same crossing
  `MT_ANTECEDENT(mt_stc_repeater_checker, a_raw_delay, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_raw_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> raw_payload == $past(
      cell_code, RAW_LATENCY
  ))
  else $error("repeater codes differ from the aligner's codes of the crossing");

  `MT_ANTECEDENT(mt_stc_repeater_checker, a_raw_stable, clk, !rst_n || !reset_seen,
                 tok_valid[POS_OUT])
  a_raw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |=> $stable(
      raw_payload
  ) [* WINDOW])
  else $error("repeater codes changed within the slot");

  `MT_ANTECEDENT(mt_stc_repeater_checker, a_payload_change, clk, !rst_n || !reset_seen, $past
                 (rst_n) && ($changed(stc_payload) || $changed(raw_payload)))
  a_payload_change :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && ($changed(
      stc_payload
  ) || $changed(
      raw_payload
  )) |-> tok_valid[POS_OUT])
  else $error("super-trigger-cell or repeater payload changed away from position 58");

endmodule

bind mt_stc_repeater mt_stc_repeater_checker u_mt_stc_repeater_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .tok_valid  (tok_valid),
    .cell_code  (cell_code),
    .energy     (energy),
    .stc_payload(stc_payload),
    .raw_payload(raw_payload)
);
