// Unit testbench of the calibration unit

`include "mt_defs.vh"

module tb_mt_unpack_calib;

  localparam int L = `MT_L;
  localparam int CELLS = `MT_CELLS;
  localparam int CODE_W = `MT_CODE_W;
  localparam int GAIN_W = `MT_GAIN_W;
  localparam int ENERGY_W = `MT_ENERGY_W;
  localparam int SUM_W = `MT_SUM_W;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int POS_IN = `MT_TP_CELLS;
  localparam int POS_OUT = `MT_TP_ENERGY;
  localparam int RANDOM_TOKENS = 240;
  localparam int MAX_TOKENS = RANDOM_TOKENS + 64;

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic [               L:0] tok_valid;
  logic [  CELLS*CODE_W-1:0] cell_code;
  logic [  CELLS*GAIN_W-1:0] cfg_gain;
  wire  [CELLS*ENERGY_W-1:0] energy;
  wire  [         SUM_W-1:0] sum_save;
  wire  [         SUM_W-1:0] sum_carry;

  mt_unpack_calib dut (
      .clk(clk),
      .rst_n(rst_n),
      .tok_valid(tok_valid),
      .cell_code(cell_code),
      .cfg_gain(cfg_gain),
      .energy(energy),
      .sum_save(sum_save),
      .sum_carry(sum_carry)
  );

  always #1 clk = ~clk;

  // Stimulus and expected results per token
  logic [CODE_W-1:0] tok_code[MAX_TOKENS][CELLS];
  logic [GAIN_W-1:0] tok_gain[MAX_TOKENS][CELLS];
  int unsigned tok_energy[MAX_TOKENS][CELLS];
  int unsigned tok_sum[MAX_TOKENS];
  int tok_start[MAX_TOKENS];
  int tokens;
  int example;
  int errors;
  int checks;

  // xorshift, so that both simulators see the same stimulus
  longint unsigned rng = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic int unsigned pick(input int unsigned limit);
    return next_random() % limit;
  endfunction

  // Reference calibration, from the code value
  function automatic int unsigned calibrate(input logic [CODE_W-1:0] code,
                                            input logic [GAIN_W-1:0] gain);
    longint unsigned e;
    longint unsigned m;
    longint unsigned value;
    e = 64'(code[6:3]);
    m = 64'(code[2:0]);
    value = (e == 0) ? m : (8 + m) << (e - 1);
    return int'((value * gain) / 1024);
  endfunction

  function automatic void add_token(input int gap);
    longint unsigned total = 0;
    for (int i = 0; i < CELLS; i++) begin
      tok_energy[tokens][i] = calibrate(tok_code[tokens][i], tok_gain[tokens][i]);
      total += 64'(tok_energy[tokens][i]);
    end
    tok_sum[tokens]   = int'(total);
    tok_start[tokens] = (tokens == 0) ? 3 : tok_start[tokens-1] + gap;
    tokens++;
  endfunction

  function automatic int random_gap();
    return (pick(4) == 0) ? 14 + int'(pick(12)) : SLOT;
  endfunction

  function automatic logic [CODE_W-1:0] random_code();
    case (pick(
        4
    ))
      0: return '0;
      1: return CODE_W'(pick(8));
      default: return CODE_W'(pick(128));
    endcase
  endfunction

  function automatic logic [GAIN_W-1:0] random_gain();
    case (pick(
        8
    ))
      0: return '0;
      1: return '1;
      2: return GAIN_W'(1024);
      default: return GAIN_W'(pick(2048));
    endcase
  endfunction

  task automatic build_tokens();
    int hot;
    tokens = 0;

    // Every cell at the largest code and gain
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = 7'h7F;
      tok_gain[tokens][i] = 11'h7FF;
    end
    add_token(SLOT);

    // All codes zero
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = '0;
      tok_gain[tokens][i] = random_gain();
    end
    add_token(SLOT);

    // One non-zero cell, on each link in turn
    for (int link = 0; link < `MT_IN_LINKS; link++) begin
      hot = 4 * link + int'(pick(4));
      for (int i = 0; i < CELLS; i++) begin
        tok_code[tokens][i] = (i == hot) ? CODE_W'(1 + pick(127)) : '0;
        tok_gain[tokens][i] = random_gain();
      end
      add_token(link % 3 == 0 ? 14 + link : SLOT);
    end

    // Four cells of energy 1000 (code value 1024, gain 1000)
    example = tokens;
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = (i >= 20 && i < 24) ? 7'h40 : '0;
      tok_gain[tokens][i] = 11'd1000;
    end
    add_token(SLOT);

    // Unit gain, every exponent and mantissa
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = CODE_W'(i * 11 % 128);
      tok_gain[tokens][i] = GAIN_W'(1024);
    end
    add_token(SLOT);

    // Sum of exactly 2^22, then just below it
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = (i < 32) ? 7'h78 : '0;
      tok_gain[tokens][i] = GAIN_W'(1024);
    end
    add_token(SLOT);
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = (i < 32) ? 7'h78 : '0;
      tok_gain[tokens][i] = (i == 5) ? GAIN_W'(1023) : GAIN_W'(1024);
    end
    add_token(SLOT);

    // Largest codes with zero gains
    for (int i = 0; i < CELLS; i++) begin
      tok_code[tokens][i] = 7'h7F;
      tok_gain[tokens][i] = '0;
    end
    add_token(SLOT);

    // Random run
    for (int t = 0; t < RANDOM_TOKENS; t++) begin
      for (int i = 0; i < CELLS; i++) begin
        tok_code[tokens][i] = random_code();
        tok_gain[tokens][i] = random_gain();
      end
      add_token(random_gap());
    end
  endtask

  // Inputs outside their window carry noise, so a late or early read shows
  task automatic drive(input int cycle);
    int pos;
    tok_valid = '0;
    for (int i = 0; i < CELLS; i++) begin
      cell_code[i*CODE_W+:CODE_W] = CODE_W'(next_random());
      cfg_gain[i*GAIN_W+:GAIN_W]  = GAIN_W'(next_random());
    end
    for (int n = 0; n < tokens; n++) begin
      pos = cycle - tok_start[n];
      if (pos >= 0 && pos <= L) begin
        tok_valid[pos] = 1'b1;
      end
      if (pos >= POS_IN && pos < POS_IN + SLOT) begin
        for (int i = 0; i < CELLS; i++) begin
          cell_code[i*CODE_W+:CODE_W] = tok_code[n][i];
          cfg_gain[i*GAIN_W+:GAIN_W]  = tok_gain[n][i];
        end
      end
    end
  endtask

  task automatic check(input int cycle);
    int pos;
    logic [SUM_W-1:0] sum;
    for (int n = 0; n < tokens; n++) begin
      pos = cycle - tok_start[n];
      if (pos >= POS_OUT && pos < POS_OUT + SLOT) begin
        for (int i = 0; i < CELLS; i++) begin
          if (energy[i*ENERGY_W+:ENERGY_W] !== ENERGY_W'(tok_energy[n][i])) begin
            errors++;
            if (errors < 10) begin
              $error("token %0d position %0d cell %0d: energy %0d, expected %0d (code %h gain %0d)",
                     n, pos, i, energy[i*ENERGY_W+:ENERGY_W], tok_energy[n][i], tok_code[n][i],
                     tok_gain[n][i]);
            end
          end
        end
        sum = sum_save + sum_carry;
        if (sum !== SUM_W'(tok_sum[n])) begin
          errors++;
          if (errors < 10) begin
            $error("token %0d position %0d: module sum %0d, expected %0d", n, pos, sum, tok_sum[n]);
          end
        end
        checks++;
      end
    end
  endtask

  initial begin
    int last_cycle;
    if ($value$plusargs("seed=%d", rng)) begin
      rng = rng | 64'h1;
    end
    build_tokens();
    errors = 0;
    checks = 0;

    if (tok_sum[0] != 23_581_440 || tok_energy[0][0] != 491_280 || tok_energy[example][20] != 1000) begin
      $fatal(1, "reference model disagrees with the specification's limits");
    end

    rst_n = 1'b0;
    tok_valid = '0;
    cell_code = '0;
    cfg_gain = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    last_cycle = tok_start[tokens-1] + POS_OUT + SLOT;
    for (int cycle = 0; cycle <= last_cycle; cycle++) begin
      drive(cycle);
      check(cycle);
      @(negedge clk);
    end

    if (checks != tokens * SLOT) begin
      $error("only %0d of %0d output cycles were checked", checks, tokens * SLOT);
    end
    if (errors != 0) begin
      $fatal(1, "tb_mt_unpack_calib: %0d mismatches", errors);
    end
    $display("PASS tb_mt_unpack_calib");
    $finish;
  end

endmodule
