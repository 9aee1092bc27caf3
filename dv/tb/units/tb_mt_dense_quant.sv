// Unit testbench of the dense layer and quantizer
`include "mt_defs.vh"

module tb_mt_dense_quant;

  parameter int ACC_W = 16;
  parameter int SEED = 1;
  parameter int RANDOM_TOKENS = 600;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINE = L + SLOT;
  localparam int ACT_POS = `MT_TP_ACT;
  localparam int LATENT_POS = `MT_TP_LATENT;
  localparam int ACTS = `MT_ACTS;
  localparam int ACTS_B = `MT_ACTS_B;
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int ACT_BITS = ACTS * `MT_ACT_W;
  localparam int WEIGHT_BITS = `MT_DENSE_WEIGHTS * `MT_WEIGHT_W;
  localparam int WEIGHTS_B = `MT_DENSE_WEIGHTS_B;
  localparam int FIELD_BITS = LATENTS * 4;
  localparam int LATENT_BITS = LATENTS * LATENT_W;
  localparam int MAX_GAP = 25;

  // Every token goes through one copy of the unit at ACC_W and one at each end of the
  // parameter's range, because the Makefile runs this testbench at the default only.
  localparam int COPIES = 3;
  localparam int COPY_ACC_W[COPIES] = '{ACC_W, 14, 24};
  localparam int RESULT_BITS = COPIES * LATENT_BITS;

  typedef struct packed {
    logic                   topology;
    logic [ACT_BITS-1:0]    activation;
    logic [WEIGHT_BITS-1:0] weight;
    logic [FIELD_BITS-1:0]  scale;
    logic [FIELD_BITS-1:0]  shift;
    logic [3:0]             width;
  } stimulus_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        start = 1'b0;
  logic      [         LINE:0] line_reg = '0;
  logic      [   ACT_BITS-1:0] activation = '0;
  logic                        cfg_dense_topology = 1'b0;
  logic      [WEIGHT_BITS-1:0] cfg_dense_weight = '0;
  logic      [ FIELD_BITS-1:0] cfg_dense_scale = '0;
  logic      [ FIELD_BITS-1:0] cfg_dense_shift = '0;
  logic      [            3:0] cfg_latent_width = 4'd5;
  logic      [RESULT_BITS-1:0] latent;

  stimulus_t                   pending                   [     $];
  logic      [RESULT_BITS-1:0] expected                  [     $];
  int                          tokens_total;
  int                          tokens_checked = 0;
  int                          tokens_b = 0;
  int                          topology_changes = 0;
  int                          cycles_checked = 0;
  int                          errors = 0;
  int                          half_cases = 0;
  int                          saturated = 0;
  int                          zeros = 0;
  int                          clamp_high                [COPIES];
  int                          clamp_low                 [COPIES];
  int                          digit_count               [     2] [5];

  always #1 clk = ~clk;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    mt_dense_quant #(
        .ACC_W(COPY_ACC_W[copy])
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .tok_valid(line_reg[L:0]),
        .activation(activation),
        .cfg_dense_topology(cfg_dense_topology),
        .cfg_dense_weight(cfg_dense_weight),
        .cfg_dense_scale(cfg_dense_scale),
        .cfg_dense_shift(cfg_dense_shift),
        .cfg_latent_width(cfg_latent_width),
        .latent(latent[copy*LATENT_BITS+:LATENT_BITS])
    );
  end

  // Reference model

  function automatic int ternary(input logic [1:0] code);
    case (code)
      2'b01:   return 1;
      2'b11:   return -1;
      default: return 0;
    endcase
  endfunction

  function automatic int nibble(input logic [3:0] code);
    return int'($signed(code));
  endfunction

  // Exact sum of latent j, before the clamp
  function automatic longint dense_sum(input stimulus_t s, input int j);
    longint sum = 0;
    if (s.topology) begin
      for (int a = 0; a < ACTS_B; a++) begin
        sum += nibble(s.weight[4*(16*j+a)+:4]) * int'(s.activation[8*a+:8]);
      end
    end else begin
      for (int a = 0; a < ACTS; a++) begin
        sum += ternary(s.weight[2*(32*j+a)+:2]) * int'(s.activation[8*a+:8]);
      end
    end
    return sum;
  endfunction

  function automatic longint clamp(input longint value, input int acc_w);
    longint high = (longint'(1) << (acc_w - 1)) - 1;
    longint low = -(longint'(1) << (acc_w - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic logic [LATENT_BITS-1:0] reference(input stimulus_t s, input int acc_w,
                                                       input bit count = 1'b0);
    logic [LATENT_BITS-1:0] result;
    longint limit = (longint'(1) << s.width) - 1;
    for (int j = 0; j < LATENTS; j++) begin
      int sh = int'(s.shift[4*j+:4]);
      longint sum = clamp(dense_sum(s, j), acc_w);
      longint product;
      longint h;
      longint value;
      product = ((sum > 0) ? sum : 0) * int'(s.scale[4*j+:4]);
      h = (sh > 0) ? (longint'(1) << (sh - 1)) : 0;
      value = (product + h) / (longint'(1) << sh);
      if (value > limit) value = limit;
      result[LATENT_W*j+:LATENT_W] = value[LATENT_W-1:0];
      if (count) begin
        if (sh > 0 && product % (longint'(1) << sh) == h) half_cases++;
        if (value == limit) saturated++;
        if (value == 0) zeros++;
      end
    end
    return result;
  endfunction

  function automatic logic [RESULT_BITS-1:0] reference_copies(input stimulus_t s);
    logic [RESULT_BITS-1:0] result;
    for (int copy = 0; copy < COPIES; copy++) begin
      result[copy*LATENT_BITS+:LATENT_BITS] = reference(s, COPY_ACC_W[copy], copy == 0);
    end
    return result;
  endfunction

  // Stimulus reach: radix-4 digits w = 4 high + low of B's weights, and clamps by copy
  function automatic void tally(input stimulus_t s);
    if (s.topology) begin
      for (int w = 0; w < WEIGHTS_B; w++) begin
        logic [3:0] code = s.weight[4*w+:4];
        int low = -2 * int'(code[1]) + int'(code[0]);
        int high = -2 * int'(code[3]) + int'(code[2]) + int'(code[1]);
        digit_count[0][low+2]++;
        digit_count[1][high+2]++;
      end
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int j = 0; j < LATENTS; j++) begin
        longint sum = dense_sum(s, j);
        if (sum != clamp(sum, COPY_ACC_W[copy])) begin
          if (sum > 0) clamp_high[copy]++;
          else clamp_low[copy]++;
        end
      end
    end
  endfunction

  // Stimulus helpers

  // B's activations sit in the low 16 places and the conv engine drives the rest to zero.
  function automatic logic [ACT_BITS-1:0] random_activation(input int style,
                                                            input bit topology = 1'b0);
    logic [ACT_BITS-1:0] act;
    for (int a = 0; a < ACTS; a++) begin
      case (style)
        0: act[8*a+:8] = 8'($urandom_range(0, 255));
        1: act[8*a+:8] = 8'($urandom_range(0, 15));
        2: act[8*a+:8] = ($urandom_range(0, 3) == 0) ? 8'd255 : 8'($urandom_range(0, 255));
        default: act[8*a+:8] = ($urandom_range(0, 2) == 0) ? 8'($urandom_range(0, 255)) : 8'd0;
      endcase
      if (topology && a >= ACTS_B) act[8*a+:8] = 8'd0;
    end
    return act;
  endfunction

  function automatic logic [ACT_BITS-1:0] uniform_activation(input int value);
    logic [ACT_BITS-1:0] act = '0;
    for (int a = 0; a < ACTS_B; a++) act[8*a+:8] = 8'(value);
    return act;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] uniform_weight(input logic [1:0] code);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < `MT_DENSE_WEIGHTS; w++) weight[2*w+:2] = code;
    return weight;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] random_weight(input int plus_bias);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < `MT_DENSE_WEIGHTS; w++) begin
      if ($urandom_range(0, 99) < plus_bias) weight[2*w+:2] = 2'b01;
      else weight[2*w+:2] = 2'($urandom_range(0, 3));
    end
    return weight;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] uniform_nibble(input int value);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < WEIGHTS_B; w++) weight[4*w+:4] = 4'(value);
    return weight;
  endfunction

  // Every code equally likely, or a share of the weights at one end of the range
  function automatic logic [WEIGHT_BITS-1:0] random_nibble(input int end_bias, input int end_value);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < WEIGHTS_B; w++) begin
      if ($urandom_range(0, 99) < end_bias) weight[4*w+:4] = 4'(end_value);
      else weight[4*w+:4] = 4'($urandom_range(0, 15));
    end
    return weight;
  endfunction

  function automatic logic [FIELD_BITS-1:0] random_field(input int low, input int high);
    logic [FIELD_BITS-1:0] field;
    for (int j = 0; j < LATENTS; j++) field[4*j+:4] = 4'($urandom_range(low, high));
    return field;
  endfunction

  function automatic logic [FIELD_BITS-1:0] uniform_field(input int value);
    return {LATENTS{4'(value)}};
  endfunction

  // A hand-worked result guards the reference itself.
  task automatic expect_hand(input stimulus_t s, input int acc_w, input int index, input int value,
                             input string what);
    logic [LATENT_BITS-1:0] result;
    result = reference(s, acc_w);
    if (int'(result[LATENT_W*index+:LATENT_W]) != value) begin
      $fatal(1, "reference gives %0d for latent %0d of %s at ACC_W %0d, hand value %0d",
             result[LATENT_W*index+:LATENT_W], index, what, acc_w, value);
    end
  endtask

  task automatic expect_hand_all(input stimulus_t s, input int index, input int value,
                                 input string what);
    for (int copy = 0; copy < COPIES; copy++) begin
      expect_hand(s, COPY_ACC_W[copy], index, value, what);
    end
  endtask

  // Weights of latent j that make B a given value from the powers-of-two activations
  function automatic bit set_sum(inout stimulus_t s, input int j, input int target);
    int full = target / 255;
    int rest;
    if (full > ACTS - 8) full = ACTS - 8;
    rest = target - 255 * full;
    if (rest > 255) return 1'b0;
    for (int a = 0; a < ACTS; a++) begin
      bit plus = (a < 8) ? rest[a] : (a - 8 < full);
      s.weight[2*(32*j+a)+:2] = plus ? 2'b01 : 2'(2 * $urandom_range(0, 1));
    end
    return 1'b1;
  endfunction

  task automatic add_directed();
    stimulus_t s;
    int hand_largest[LATENTS] = '{
        511,
        511,
        511,
        511,
        511,
        511,
        511,
        511,
        478,
        239,
        120,
        60,
        30,
        15,
        7,
        4
    };

    // Largest sums, B = 32 x 255, scaled by 15
    s.topology = 1'b0;
    s.activation = {ACTS{8'd255}};
    s.weight = uniform_weight(2'b01);
    s.scale = uniform_field(15);
    for (int j = 0; j < LATENTS; j++) s.shift[4*j+:4] = 4'(j);
    s.width = 4'd9;
    for (int j = 0; j < LATENTS; j++) expect_hand_all(s, j, hand_largest[j], "largest sums");
    pending.push_back(s);

    // Saturation at every latent width
    s.shift = uniform_field(0);
    for (int width = `MT_LW_MIN; width <= `MT_LW_MAX; width++) begin
      s.width = 4'(width);
      expect_hand_all(s, 0, (1 << width) - 1, "saturation");
      pending.push_back(s);
    end

    // All weights -1, both zero codes, zero scale
    s.weight = uniform_weight(2'b11);
    s.shift  = random_field(0, 15);
    s.width  = 4'd9;
    expect_hand_all(s, 0, 0, "negative sums");
    pending.push_back(s);
    s.weight = uniform_weight(2'b10);
    expect_hand_all(s, 0, 0, "alternate zero code");
    pending.push_back(s);
    s.activation = random_activation(0);
    s.weight = random_weight(60);
    s.scale = uniform_field(0);
    expect_hand_all(s, 0, 0, "zero scale");
    pending.push_back(s);

    // Exactly half, and one below, with latent j shifted by j
    for (int a = 0; a < ACTS; a++) s.activation[8*a+:8] = (a < 8) ? 8'(1 << a) : 8'd255;
    for (int j = 0; j < LATENTS; j++) s.shift[4*j+:4] = 4'(j);
    s.width = 4'd9;
    for (int odd = 1; odd <= 3; odd += 2) begin
      for (int below = 0; below < 2; below++) begin
        for (int j = 0; j < LATENTS; j++) begin
          int target = (j == 0) ? 300 : (1 << (j - 1)) * odd - below;
          int hand = (j == 0) ? 300 : ((below != 0) ? (odd - 1) / 2 : (odd + 1) / 2);
          bit found = 1'b0;
          for (int scale = 15; scale >= 1 && !found; scale--) begin
            if (target % scale == 0 && set_sum(s, j, target / scale)) begin
              s.scale[4*j+:4] = 4'(scale);
              found = 1'b1;
            end
          end
          if (!found) begin
            void'(set_sum(s, j, 0));
            s.scale[4*j+:4] = 4'd1;
            hand = 0;
          end
          expect_hand_all(s, j, hand, "half case");
        end
        pending.push_back(s);
      end
    end
  endtask

  task automatic add_directed_b();
    stimulus_t s;
    stimulus_t crossing_a;

    // Every weight -8 on activations of 255: B = -32,640, clamped to -8,192 at ACC_W 14
    s.topology = 1'b1;
    s.activation = uniform_activation(255);
    s.weight = uniform_nibble(-8);
    s.scale = uniform_field(15);
    s.shift = uniform_field(0);
    s.width = 4'd9;
    for (int j = 0; j < LATENTS; j++) expect_hand_all(s, j, 0, "every weight -8");
    pending.push_back(s);

    // Every weight +7: B = 28,560, which clamps to 8,191 at ACC_W 14
    s.weight = uniform_nibble(7);
    s.scale  = uniform_field(1);
    s.shift  = uniform_field(6);
    for (int j = 0; j < LATENTS; j++) begin
      expect_hand(s, 14, j, 128, "every weight +7");
      expect_hand(s, 16, j, 446, "every weight +7");
      expect_hand(s, 24, j, 446, "every weight +7");
    end
    pending.push_back(s);
    s.scale = uniform_field(15);
    for (int j = 0; j < LATENTS; j++) s.shift[4*j+:4] = 4'(j);
    pending.push_back(s);

    // Alternating +7 and -8 on every other activation: +14,280, then -16,320
    s.scale = uniform_field(1);
    s.shift = uniform_field(5);
    for (int w = 0; w < WEIGHTS_B; w++) s.weight[4*w+:4] = (w % 2 == 0) ? 4'(7) : 4'(-8);
    for (int a = 0; a < ACTS_B; a++) s.activation[8*a+:8] = (a % 2 == 0) ? 8'd255 : 8'd0;
    for (int j = 0; j < LATENTS; j++) begin
      expect_hand(s, 14, j, 256, "alternating signs");
      expect_hand(s, 16, j, 446, "alternating signs");
    end
    pending.push_back(s);
    for (int a = 0; a < ACTS_B; a++) s.activation[8*a+:8] = (a % 2 == 0) ? 8'd0 : 8'd255;
    for (int j = 0; j < LATENTS; j++) expect_hand_all(s, j, 0, "alternating signs");
    pending.push_back(s);
    for (int n = 0; n < 6; n++) begin
      for (int j = 0; j < LATENTS; j++) begin
        int magnitude = $urandom_range(1, 8);
        for (int a = 0; a < ACTS_B; a++) begin
          s.weight[4*(16*j+a)+:4] = (a % 2 == n % 2) ? 4'(magnitude - (magnitude == 8)) :
              4'(-magnitude);
        end
      end
      s.activation = random_activation(n % 4, 1'b1);
      s.scale = random_field(1, 15);
      s.shift = random_field(0, 12);
      s.width = 4'($urandom_range(`MT_LW_MIN, `MT_LW_MAX));
      pending.push_back(s);
    end

    // One activation of 255 on weight -8 is -2,040 from the high digit -2 alone.
    // Nine +1 weights of 255 leave B = 255, and latent j puts the -8 on activation j.
    s.activation = uniform_activation(255);
    s.scale = uniform_field(1);
    s.shift = uniform_field(0);
    s.width = 4'd9;
    s.weight = '0;
    for (int j = 0; j < LATENTS; j++) begin
      s.weight[4*(16*j+j)+:4] = 4'(-8);
      for (int k = 1; k <= 9; k++) s.weight[4*(16*j+(j+k)%16)+:4] = 4'(1);
      expect_hand_all(s, j, 255, "activation of 255 on -8");
    end
    pending.push_back(s);
    s.weight = '0;
    for (int j = 0; j < LATENTS; j++) begin
      s.weight[4*(16*j+j)+:4] = 4'(-8);
      expect_hand_all(s, j, 0, "lone -8");
    end
    pending.push_back(s);

    // The same bits read by A and by B in turn, one slot apart
    s.activation = random_activation(0, 1'b1);
    s.weight = random_nibble(0, 0);
    s.scale = random_field(1, 15);
    s.shift = random_field(3, 9);
    s.width = 4'd9;
    crossing_a = s;
    crossing_a.topology = 1'b0;
    for (int n = 0; n < 4; n++) begin
      pending.push_back(s);
      pending.push_back(crossing_a);
    end
  endtask

  task automatic add_random(input int count);
    stimulus_t s;
    for (int n = 0; n < count; n++) begin
      s.topology   = $urandom_range(0, 1);
      s.activation = random_activation($urandom_range(0, 3), s.topology);
      if (!s.topology) begin
        s.weight = random_weight(20 * $urandom_range(0, 3));
      end else begin
        case ($urandom_range(
            0, 3
        ))
          0: s.weight = random_nibble(40, 7);
          1: s.weight = random_nibble(40, -8);
          default: s.weight = random_nibble(0, 0);
        endcase
      end
      s.scale = random_field(0, 15);
      s.shift = ($urandom_range(0, 1) == 0) ? random_field(0, 15) : random_field(5, 12);
      s.width = 4'($urandom_range(`MT_LW_MIN, `MT_LW_MAX));
      pending.push_back(s);
    end
  endtask

  // Token line, as the time base shifts it
  always @(posedge clk) begin
    if (!rst_n) line_reg <= '0;
    else line_reg <= {line_reg[LINE-1:0], start};
  end

  // Activations and the dense group for each token from position 49; noise outside the window
  always @(posedge clk) begin
    if (line_reg[ACT_POS-1]) begin
      stimulus_t s;
      s = pending.pop_front();
      activation <= s.activation;
      cfg_dense_topology <= s.topology;
      cfg_dense_weight <= s.weight;
      cfg_dense_scale <= s.scale;
      cfg_dense_shift <= s.shift;
      cfg_latent_width <= s.width;
      expected.push_back(reference_copies(s));
      tally(s);
      if (s.topology) tokens_b++;
      if (s.topology != cfg_dense_topology) topology_changes++;
    end else if (!(|line_reg[ACT_POS+SLOT-2:ACT_POS])) begin
      activation <= random_activation(0);
    end
  end

  // Every cycle of the validity window
  always @(negedge clk) begin
    if (rst_n && |line_reg[LATENT_POS+SLOT-1:LATENT_POS]) begin
      if (expected.size() == 0) begin
        $fatal(1, "token in the latent window with no expected result");
      end
      if (latent !== expected[0]) begin
        errors++;
        if (errors <= 10) begin
          for (int copy = 0; copy < COPIES; copy++) begin
            for (int j = 0; j < LATENTS; j++) begin
              int bit_index;
              bit_index = copy * LATENT_BITS + LATENT_W * j;
              if (latent[bit_index+:LATENT_W] !== expected[0][bit_index+:LATENT_W]) begin
                $error("token %0d, ACC_W %0d, latent %0d: got %0d, expected %0d", tokens_checked,
                       COPY_ACC_W[copy], j, latent[bit_index+:LATENT_W],
                       expected[0][bit_index+:LATENT_W]);
              end
            end
          end
        end
      end
      cycles_checked++;
      if (line_reg[LATENT_POS+SLOT-1]) begin
        void'(expected.pop_front());
        tokens_checked++;
      end
    end
  end

  initial begin
    int gap;
    string missed;
    void'($urandom(SEED));
    for (int copy = 0; copy < COPIES; copy++) begin
      clamp_high[copy] = 0;
      clamp_low[copy]  = 0;
    end
    for (int place = 0; place < 2; place++) begin
      for (int digit = 0; digit < 5; digit++) digit_count[place][digit] = 0;
    end
    add_directed();
    add_directed_b();
    add_random(RANDOM_TOKENS);
    tokens_total = pending.size();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int n = 0; n < tokens_total; n++) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      gap = ($urandom_range(0, 3) == 0) ? $urandom_range(SLOT + 1, MAX_GAP) : SLOT;
      repeat (gap - 1) @(posedge clk);
    end
    repeat (LINE + 2) @(posedge clk);

    if (tokens_checked != tokens_total || cycles_checked != tokens_total * SLOT) begin
      $fatal(1, "checked %0d of %0d tokens in %0d cycles", tokens_checked, tokens_total,
             cycles_checked);
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatching cycles", errors);
    end

    // The stimulus must reach every digit of B in both places and the clamp on both sides.
    // The low digit reads a zero below bit 0, so it is never +2.
    missed = "";
    for (int place = 0; place < 2; place++) begin
      for (int digit = 0; digit < 5; digit++) begin
        if (digit_count[place][digit] == 0 && (place == 1 || digit != 4)) begin
          missed = {missed, $sformatf(" %s digit %0d", place ? "high" : "low", digit - 2)};
        end
      end
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      if (COPY_ACC_W[copy] < 16 && clamp_high[copy] == 0) begin
        missed = {missed, $sformatf(" upper clamp at ACC_W %0d", COPY_ACC_W[copy])};
      end
      if (COPY_ACC_W[copy] < 16 && clamp_low[copy] == 0) begin
        missed = {missed, $sformatf(" lower clamp at ACC_W %0d", COPY_ACC_W[copy])};
      end
    end
    if (missed != "") begin
      $fatal(1, "stimulus never reached:%s", missed);
    end

    $display("ACC_W %0d, 14 and 24: %0d tokens, %0d of them B, %0d topology changes", ACC_W,
             tokens_total, tokens_b, topology_changes);
    $display("outputs at ACC_W %0d: %0d exactly half, %0d saturated, %0d zero", ACC_W, half_cases,
             saturated, zeros);
    for (int copy = 0; copy < COPIES; copy++) begin
      $display("ACC_W %0d: %0d latents clamped high, %0d low", COPY_ACC_W[copy], clamp_high[copy],
               clamp_low[copy]);
    end
    for (int place = 0; place < 2; place++) begin
      $display("%s digits -2 to +2: %0d %0d %0d %0d %0d", place ? "high" : "low",
               digit_count[place][0], digit_count[place][1], digit_count[place][2],
               digit_count[place][3], digit_count[place][4]);
    end
    $display("PASS tb_mt_dense_quant");
    $finish;
  end

endmodule
