// Invariants of the normalizer

`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_normalizer_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                   `MT_L:0] tok_valid,
    input logic [`MT_CELLS*`MT_ENERGY_W-1:0] energy,
    input logic [             `MT_SUM_W-1:0] sum_save,
    input logic [             `MT_SUM_W-1:0] sum_carry,
    input logic [  `MT_CELLS*`MT_FRAC_W-1:0] fraction,
    input logic [             `MT_SUM_W-1:0] module_sum,
    input logic                              zero_sum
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
  localparam int FRAC_W = `MT_FRAC_W;
  localparam int SUM_W = `MT_SUM_W;
  localparam int POS_IN = `MT_TP_ENERGY;
  localparam int POS_FRAC = `MT_TP_FRAC;
  localparam int POS_PACK = `MT_TP_PACK;
  localparam int FRAC_LATENCY = POS_FRAC - POS_IN;
  localparam int SUM_LATENCY = POS_PACK - POS_IN;
  localparam int WINDOW = `MT_SLOT_CYCLES - 1;
  localparam int FRAC_MAX = (1 << FRAC_W) - 1;

  // Each fraction is within about 3/4 of E_i x 256 / S, so the 48 add up to 256 +- 36
  localparam int TOTAL_LOW = 220;
  localparam int TOTAL_HIGH = 280;

  logic        [SUM_W-1:0] input_sum;
  int unsigned             fraction_total;

  assign input_sum = sum_save + sum_carry;

  always_comb begin
    fraction_total = 0;
    for (int i = 0; i < CELLS; i++) begin
      fraction_total = fraction_total + 32'(fraction[i*FRAC_W+:FRAC_W]);
    end
  end

  // A zero energy gives a zero fraction, and an energy equal to a non-zero sum saturates
  function automatic logic cells_consistent(input logic [CELLS*ENERGY_W-1:0] energies,
                                            input logic [SUM_W-1:0] sum,
                                            input logic [CELLS*FRAC_W-1:0] fractions);
    logic [ENERGY_W-1:0] cell_energy;
    logic [  FRAC_W-1:0] cell_fraction;
    cells_consistent = 1'b1;
    for (int i = 0; i < CELLS; i++) begin
      cell_energy   = energies[i*ENERGY_W+:ENERGY_W];
      cell_fraction = fractions[i*FRAC_W+:FRAC_W];
      if (cell_energy == 0 && cell_fraction != 0) begin
        cells_consistent = 1'b0;
      end
      if (sum != 0 && SUM_W'(cell_energy) == sum && int'(cell_fraction) != FRAC_MAX) begin
        cells_consistent = 1'b0;
      end
    end
  endfunction

  // Token line and inputs
  a_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_PACK:POS_IN+1] == $past(
      tok_valid[POS_PACK-1:POS_IN]
  ));

  `MT_ANTECEDENT(mt_normalizer_checker, a_spacing, clk, !rst_n || !reset_seen, tok_valid[POS_IN])
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tok_valid[POS_IN] |=> !tok_valid[POS_IN] [* WINDOW]);

  `MT_ANTECEDENT(mt_normalizer_checker, a_inputs_stable, clk, !rst_n || !reset_seen,
                 tok_valid[POS_IN])
  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_IN] |=> ($stable(
      energy
  ) && $stable(
      input_sum
  )) [* WINDOW]);

  // Fractions
  `MT_ANTECEDENT(mt_normalizer_checker, a_fraction_known, clk, !rst_n || !reset_seen,
                 tok_valid[POS_FRAC])
  a_fraction_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_FRAC] |-> !$isunknown(
      fraction
  ));

  `MT_ANTECEDENT(mt_normalizer_checker, a_fraction_stable, clk, !rst_n || !reset_seen,
                 tok_valid[POS_FRAC])
  a_fraction_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_FRAC] |=> $stable(
      fraction
  ) [* WINDOW]);

  `MT_ANTECEDENT(mt_normalizer_checker, a_fraction_zero_sum, clk, !rst_n || !reset_seen,
                 tok_valid[POS_FRAC] && $past(input_sum, FRAC_LATENCY) == 0)
  a_fraction_zero_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_FRAC] && $past(
      input_sum, FRAC_LATENCY
  ) == 0 |-> fraction == 0);

  `MT_ANTECEDENT(mt_normalizer_checker, a_fraction_total, clk, !rst_n || !reset_seen,
                 tok_valid[POS_FRAC] && $past(input_sum, FRAC_LATENCY) != 0)
  a_fraction_total :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_FRAC] && $past(
      input_sum, FRAC_LATENCY
  ) != 0 |-> fraction_total inside {[TOTAL_LOW : TOTAL_HIGH]});

  `MT_ANTECEDENT(mt_normalizer_checker, a_fraction_cells, clk, !rst_n || !reset_seen,
                 tok_valid[POS_FRAC])
  a_fraction_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_FRAC] |-> cells_consistent(
      $past(energy, FRAC_LATENCY), $past(input_sum, FRAC_LATENCY), fraction
  ));

  // Module sum and zero flag
  `MT_ANTECEDENT(mt_normalizer_checker, a_sum_known, clk, !rst_n || !reset_seen,
                 tok_valid[POS_PACK])
  a_sum_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_PACK] |-> !$isunknown(
      {module_sum, zero_sum}
  ));

  `MT_ANTECEDENT(mt_normalizer_checker, a_sum_stable, clk, !rst_n || !reset_seen,
                 tok_valid[POS_PACK])
  a_sum_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_PACK] |=> ($stable(
      module_sum
  ) && $stable(
      zero_sum
  )) [* WINDOW]);

  `MT_ANTECEDENT(mt_normalizer_checker, a_sum_delay, clk, !rst_n || !reset_seen,
                 tok_valid[POS_PACK])
  a_sum_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_PACK] |-> module_sum == $past(
      input_sum, SUM_LATENCY
  ));

  `MT_ANTECEDENT(mt_normalizer_checker, a_zero_flag, clk, !rst_n || !reset_seen,
                 tok_valid[POS_PACK])
  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tok_valid[POS_PACK] |-> zero_sum == (module_sum == 0));

endmodule

bind mt_normalizer mt_normalizer_checker u_mt_normalizer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .energy(energy),
    .sum_save(sum_save),
    .sum_carry(sum_carry),
    .fraction(fraction),
    .module_sum(module_sum),
    .zero_sum(zero_sum)
);
