// Unit testbench of the normalizer

`include "mt_defs.vh"

module tb_mt_normalizer;

  localparam int L = `MT_L;
  localparam int CELLS = `MT_CELLS;
  localparam int ENERGY_W = `MT_ENERGY_W;
  localparam int FRAC_W = `MT_FRAC_W;
  localparam int SUM_W = `MT_SUM_W;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int POS_IN = `MT_TP_ENERGY;
  localparam int POS_FRAC = `MT_TP_FRAC;
  localparam int POS_PACK = `MT_TP_PACK;
  localparam int MAX_ENERGY = 491_280;
  localparam int MAX_SUM = CELLS * MAX_ENERGY;
  localparam int RANDOM_TOKENS = 300;
  localparam int MAX_TOKENS = RANDOM_TOKENS + 160;

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic [               L:0] tok_valid;
  logic [CELLS*ENERGY_W-1:0] energy;
  logic [         SUM_W-1:0] sum_save;
  logic [         SUM_W-1:0] sum_carry;
  wire  [  CELLS*FRAC_W-1:0] fraction;
  wire  [         SUM_W-1:0] module_sum;
  wire                       zero_sum;

  mt_normalizer dut (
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

  always #1 clk = ~clk;

  // Stimulus and expected results per token
  int unsigned tok_energy[MAX_TOKENS][CELLS];
  int unsigned tok_fraction[MAX_TOKENS][CELLS];
  int unsigned tok_sum[MAX_TOKENS];
  logic [SUM_W-1:0] tok_save[MAX_TOKENS];
  int tok_start[MAX_TOKENS];
  int tokens;
  int example;
  int errors;
  int frac_checks;
  int sum_checks;

  // xorshift, so that both simulators see the same stimulus
  longint unsigned rng = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic int unsigned pick(input int unsigned limit);
    return next_random() % limit;
  endfunction

  // Reference normalizer, from the integer steps of the specification
  function automatic void reference(input int n);
    longint unsigned sum = 0;
    longint unsigned recip;
    longint unsigned cut;
    longint unsigned scaled;
    int p;
    int s;
    int t;
    for (int i = 0; i < CELLS; i++) begin
      sum += 64'(tok_energy[n][i]);
    end
    tok_sum[n] = int'(sum);
    if (sum == 0) begin
      for (int i = 0; i < CELLS; i++) begin
        tok_fraction[n][i] = 0;
      end
      return;
    end
    p = 0;
    while ((sum >> (p + 1)) != 0) begin
      p++;
    end
    recip = (longint'(1) << (p + 12)) / sum;
    s = (p > 11) ? p - 11 : 0;
    t = p - s + 4;
    for (int i = 0; i < CELLS; i++) begin
      cut = 64'(tok_energy[n][i]) / (longint'(1) << s);
      scaled = (cut * recip + (longint'(1) << (t - 1))) / (longint'(1) << t);
      tok_fraction[n][i] = (scaled > 255) ? 255 : int'(scaled);
    end
  endfunction

  function automatic void add_token(input int gap);
    reference(tokens);
    tok_save[tokens]  = SUM_W'(next_random());
    tok_start[tokens] = (tokens == 0) ? 3 : tok_start[tokens-1] + gap;
    tokens++;
  endfunction

  function automatic int random_gap();
    return (pick(4) == 0) ? 14 + int'(pick(12)) : SLOT;
  endfunction

  // Spreads a total over the cells at random, each within the energy range
  function automatic void spread(input int unsigned total);
    int unsigned left = total;
    int unsigned low;
    int unsigned high;
    for (int i = 0; i < CELLS; i++) begin
      low = (left > (CELLS - 1 - i) * MAX_ENERGY) ? left - (CELLS - 1 - i) * MAX_ENERGY : 0;
      high = (left < MAX_ENERGY) ? left : MAX_ENERGY;
      tok_energy[tokens][i] = low + pick(high - low + 1);
      left -= tok_energy[tokens][i];
    end
  endfunction

  function automatic int unsigned random_energy(input int kind);
    int unsigned value;
    case (kind)
      0: value = pick(MAX_ENERGY + 1);
      1: value = (pick(3) == 0) ? pick(1 << (1 + pick(19))) : 0;
      2: value = pick(16);
      default: value = pick(1 << (1 + pick(18)));
    endcase
    return (value > MAX_ENERGY) ? MAX_ENERGY : value;
  endfunction

  task automatic build_tokens();
    int hot;
    int kind;
    int unsigned target;
    tokens = 0;

    // All zero
    for (int i = 0; i < CELLS; i++) begin
      tok_energy[tokens][i] = 0;
    end
    add_token(SLOT);

    // One non-zero cell saturates
    for (int v = 0; v < 8; v++) begin
      hot = int'(pick(CELLS));
      for (int i = 0; i < CELLS; i++) begin
        tok_energy[tokens][i] = 0;
      end
      case (v)
        0: tok_energy[tokens][hot] = 1;
        1: tok_energy[tokens][hot] = 2;
        2: tok_energy[tokens][hot] = 2047;
        3: tok_energy[tokens][hot] = 4095;
        4: tok_energy[tokens][hot] = 4096;
        5: tok_energy[tokens][hot] = MAX_ENERGY;
        default: tok_energy[tokens][hot] = 1 + pick(MAX_ENERGY);
      endcase
      add_token(v == 3 ? 20 : SLOT);
    end

    // Four cells of energy 1000
    example = tokens;
    for (int i = 0; i < CELLS; i++) begin
      tok_energy[tokens][i] = (i >= 8 && i < 12) ? 1000 : 0;
    end
    add_token(SLOT);

    // Every cell at the largest energy, and every cell equal
    for (int i = 0; i < CELLS; i++) begin
      tok_energy[tokens][i] = MAX_ENERGY;
    end
    add_token(SLOT);
    for (int i = 0; i < CELLS; i++) begin
      tok_energy[tokens][i] = 1;
    end
    add_token(SLOT);

    // Sums at and next to each power of two
    for (int k = 0; k < SUM_W; k++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        target = (1 << k) + delta;
        if (target == 0 || target > MAX_SUM) continue;
        spread(target);
        add_token((k % 5 == 0) ? 14 + k % 11 : SLOT);
      end
    end

    // Random run over several magnitude mixes
    for (int n = 0; n < RANDOM_TOKENS; n++) begin
      kind = int'(pick(4));
      for (int i = 0; i < CELLS; i++) begin
        tok_energy[tokens][i] = random_energy(kind);
      end
      add_token(random_gap());
    end
  endtask

  // Inputs outside their window carry noise, so a late or early read shows
  task automatic drive(input int cycle);
    int pos;
    tok_valid = '0;
    for (int i = 0; i < CELLS; i++) begin
      energy[i*ENERGY_W+:ENERGY_W] = ENERGY_W'(next_random());
    end
    sum_save  = SUM_W'(next_random());
    sum_carry = SUM_W'(next_random());
    for (int n = 0; n < tokens; n++) begin
      pos = cycle - tok_start[n];
      if (pos >= 0 && pos <= L) begin
        tok_valid[pos] = 1'b1;
      end
      if (pos >= POS_IN && pos < POS_IN + SLOT) begin
        for (int i = 0; i < CELLS; i++) begin
          energy[i*ENERGY_W+:ENERGY_W] = ENERGY_W'(tok_energy[n][i]);
        end
        sum_save  = tok_save[n];
        sum_carry = SUM_W'(tok_sum[n]) - tok_save[n];
      end
    end
  endtask

  task automatic check(input int cycle);
    int pos;
    for (int n = 0; n < tokens; n++) begin
      pos = cycle - tok_start[n];
      if (pos >= POS_FRAC && pos < POS_FRAC + SLOT) begin
        for (int i = 0; i < CELLS; i++) begin
          if (fraction[i*FRAC_W+:FRAC_W] !== FRAC_W'(tok_fraction[n][i])) begin
            errors++;
            if (errors < 10) begin
              $error("token %0d position %0d cell %0d: fraction %0d, expected %0d (E %0d, S %0d)",
                     n, pos, i, fraction[i*FRAC_W+:FRAC_W], tok_fraction[n][i], tok_energy[n][i],
                     tok_sum[n]);
            end
          end
        end
        frac_checks++;
      end
      if (pos >= POS_PACK && pos < POS_PACK + SLOT) begin
        if (module_sum !== SUM_W'(tok_sum[n]) || zero_sum !== (tok_sum[n] == 0)) begin
          errors++;
          if (errors < 10) begin
            $error("token %0d position %0d: module sum %0d zero %b, expected %0d", n, pos,
                   module_sum, zero_sum, tok_sum[n]);
          end
        end
        sum_checks++;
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
    frac_checks = 0;
    sum_checks = 0;

    if (tok_fraction[example][8] != 64 || tok_sum[example] != 4000) begin
      $fatal(1, "reference model disagrees with the specification's example");
    end

    rst_n = 1'b0;
    tok_valid = '0;
    energy = '0;
    sum_save = '0;
    sum_carry = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    last_cycle = tok_start[tokens-1] + POS_PACK + SLOT;
    for (int cycle = 0; cycle <= last_cycle; cycle++) begin
      drive(cycle);
      check(cycle);
      @(negedge clk);
    end

    if (frac_checks != tokens * SLOT || sum_checks != tokens * SLOT) begin
      $error("only %0d and %0d of %0d output cycles were checked", frac_checks, sum_checks,
             tokens * SLOT);
    end
    if (errors != 0) begin
      $fatal(1, "tb_mt_normalizer: %0d mismatches", errors);
    end
    $display("PASS tb_mt_normalizer");
    $finish;
  end

endmodule
