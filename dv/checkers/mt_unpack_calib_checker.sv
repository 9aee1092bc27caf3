// Invariants of the calibration unit

`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_unpack_calib_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                   `MT_L:0] tok_valid,
    input logic [  `MT_CELLS*`MT_CODE_W-1:0] cell_code,
    input logic [  `MT_CELLS*`MT_GAIN_W-1:0] cfg_gain,
    input logic [`MT_CELLS*`MT_ENERGY_W-1:0] energy,
    input logic [             `MT_SUM_W-1:0] sum_save,
    input logic [             `MT_SUM_W-1:0] sum_carry
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int CELLS = `MT_CELLS;
  localparam int CODE_W = `MT_CODE_W;
  localparam int GAIN_W = `MT_GAIN_W;
  localparam int ENERGY_W = `MT_ENERGY_W;
  localparam int SUM_W = `MT_SUM_W;
  localparam int POS_IN = `MT_TP_CELLS;
  localparam int POS_OUT = `MT_TP_ENERGY;
  localparam int LATENCY = POS_OUT - POS_IN;
  localparam int WINDOW = `MT_SLOT_CYCLES - 1;
  localparam int MAX_ENERGY = 491280;

  logic [SUM_W-1:0] carry_save_sum;
  logic [SUM_W-1:0] energy_total;
  logic             energy_in_range;

  assign carry_save_sum = sum_save + sum_carry;

  always_comb begin
    energy_total = '0;
    energy_in_range = 1'b1;
    for (int i = 0; i < CELLS; i++) begin
      energy_total = energy_total + SUM_W'(energy[i*ENERGY_W+:ENERGY_W]);
      if (int'(energy[i*ENERGY_W+:ENERGY_W]) > MAX_ENERGY) begin
        energy_in_range = 1'b0;
      end
    end
  end

  // A zero code or gain gives a zero energy, and a gain below 2 keeps E below twice the code value
  function automatic logic energy_bounded(input logic [CELLS*CODE_W-1:0] codes,
                                          input logic [CELLS*GAIN_W-1:0] gains,
                                          input logic [CELLS*ENERGY_W-1:0] energies);
    logic [CODE_W-1:0] code;
    longint unsigned value;
    longint unsigned cell_energy;
    energy_bounded = 1'b1;
    for (int i = 0; i < CELLS; i++) begin
      code  = codes[i*CODE_W+:CODE_W];
      value = 64'(code[2:0]);
      if (code[6:3] != 0) begin
        value = (value + 8) << (code[6:3] - 1);
      end
      cell_energy = 64'(energies[i*ENERGY_W+:ENERGY_W]);
      if ((code == 0 || gains[i*GAIN_W+:GAIN_W] == 0) && cell_energy != 0) begin
        energy_bounded = 1'b0;
      end
      if (cell_energy >= 2 * value && cell_energy != 0) begin
        energy_bounded = 1'b0;
      end
    end
  endfunction

  // Token line
  a_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT:POS_IN+1] == $past(
      tok_valid[POS_OUT-1:POS_IN]
  ));

  `MT_ANTECEDENT(mt_unpack_calib_checker, a_spacing, clk, !rst_n || !reset_seen, tok_valid[POS_IN])
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tok_valid[POS_IN] |=> !tok_valid[POS_IN] [* WINDOW]);

  // Outputs
  `MT_ANTECEDENT(mt_unpack_calib_checker, a_known, clk, !rst_n || !reset_seen, tok_valid[POS_OUT])
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> !$isunknown(
      {energy, sum_save, sum_carry}
  ));

  `MT_ANTECEDENT(mt_unpack_calib_checker, a_stable, clk, !rst_n || !reset_seen, tok_valid[POS_OUT])
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |=> ($stable(
      energy
  ) && $stable(
      sum_save
  ) && $stable(
      sum_carry
  )) [* WINDOW]);

  `MT_ANTECEDENT(mt_unpack_calib_checker, a_sum, clk, !rst_n || !reset_seen, tok_valid[POS_OUT])
  a_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tok_valid[POS_OUT] |-> carry_save_sum == energy_total);

  `MT_ANTECEDENT(mt_unpack_calib_checker, a_range, clk, !rst_n || !reset_seen, tok_valid[POS_OUT])
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> energy_in_range);

  `MT_ANTECEDENT(mt_unpack_calib_checker, a_bounded, clk, !rst_n || !reset_seen, tok_valid[POS_OUT])
  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tok_valid[POS_OUT] |-> energy_bounded(
      $past(cell_code, LATENCY), $past(cfg_gain, LATENCY), energy
  ));

endmodule

bind mt_unpack_calib mt_unpack_calib_checker u_mt_unpack_calib_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .cell_code(cell_code),
    .cfg_gain(cfg_gain),
    .energy(energy),
    .sum_save(sum_save),
    .sum_carry(sum_carry)
);
