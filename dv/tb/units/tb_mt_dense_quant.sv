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
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int ACT_BITS = ACTS * `MT_ACT_W;
  localparam int WEIGHT_BITS = `MT_DENSE_WEIGHTS * `MT_WEIGHT_W;
  localparam int FIELD_BITS = LATENTS * 4;
  localparam int LATENT_BITS = LATENTS * LATENT_W;
  localparam int MAX_GAP = 25;

  typedef struct packed {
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
  logic      [WEIGHT_BITS-1:0] cfg_dense_weight = '0;
  logic      [ FIELD_BITS-1:0] cfg_dense_scale = '0;
  logic      [ FIELD_BITS-1:0] cfg_dense_shift = '0;
  logic      [            3:0] cfg_latent_width = 4'd5;
  logic      [LATENT_BITS-1:0] latent;

  stimulus_t                   pending                 [$];
  logic      [LATENT_BITS-1:0] expected                [$];
  int                          tokens_total;
  int                          tokens_checked = 0;
  int                          cycles_checked = 0;
  int                          errors = 0;
  int                          half_cases = 0;
  int                          saturated = 0;
  int                          zeros = 0;

  always #1 clk = ~clk;

  mt_dense_quant #(
      .ACC_W(ACC_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tok_valid(line_reg[L:0]),
      .activation(activation),
      .cfg_dense_weight(cfg_dense_weight),
      .cfg_dense_scale(cfg_dense_scale),
      .cfg_dense_shift(cfg_dense_shift),
      .cfg_latent_width(cfg_latent_width),
      .latent(latent)
  );

  // Reference model

  function automatic int ternary(input logic [1:0] code);
    case (code)
      2'b01:   return 1;
      2'b11:   return -1;
      default: return 0;
    endcase
  endfunction

  function automatic logic [LATENT_BITS-1:0] reference(input stimulus_t s, input bit count = 1'b0);
    logic [LATENT_BITS-1:0] result;
    longint limit = (longint'(1) << s.width) - 1;
    for (int j = 0; j < LATENTS; j++) begin
      int sh = int'(s.shift[4*j+:4]);
      longint sum = 0;
      longint product;
      longint h;
      longint value;
      for (int a = 0; a < ACTS; a++) begin
        sum += ternary(s.weight[2*(32*j+a)+:2]) * int'(s.activation[8*a+:8]);
      end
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

  // Stimulus helpers

  function automatic logic [ACT_BITS-1:0] random_activation(input int style);
    logic [ACT_BITS-1:0] act;
    for (int a = 0; a < ACTS; a++) begin
      case (style)
        0: act[8*a+:8] = 8'($urandom_range(0, 255));
        1: act[8*a+:8] = 8'($urandom_range(0, 15));
        2: act[8*a+:8] = ($urandom_range(0, 3) == 0) ? 8'd255 : 8'($urandom_range(0, 255));
        default: act[8*a+:8] = ($urandom_range(0, 2) == 0) ? 8'($urandom_range(0, 255)) : 8'd0;
      endcase
    end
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

  function automatic logic [FIELD_BITS-1:0] random_field(input int low, input int high);
    logic [FIELD_BITS-1:0] field;
    for (int j = 0; j < LATENTS; j++) field[4*j+:4] = 4'($urandom_range(low, high));
    return field;
  endfunction

  function automatic logic [FIELD_BITS-1:0] uniform_field(input int value);
    return {LATENTS{4'(value)}};
  endfunction

  // A hand-worked result guards the reference itself.
  task automatic expect_hand(input stimulus_t s, input int index, input int value,
                             input string what);
    logic [LATENT_BITS-1:0] result;
    result = reference(s);
    if (int'(result[LATENT_W*index+:LATENT_W]) != value) begin
      $fatal(1, "reference gives %0d for latent %0d of %s, hand value %0d",
             result[LATENT_W*index+:LATENT_W], index, what, value);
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
    s.activation = {ACTS{8'd255}};
    s.weight = uniform_weight(2'b01);
    s.scale = uniform_field(15);
    for (int j = 0; j < LATENTS; j++) s.shift[4*j+:4] = 4'(j);
    s.width = 4'd9;
    for (int j = 0; j < LATENTS; j++) expect_hand(s, j, hand_largest[j], "largest sums");
    pending.push_back(s);

    // Saturation at every latent width
    s.shift = uniform_field(0);
    for (int width = `MT_LW_MIN; width <= `MT_LW_MAX; width++) begin
      s.width = 4'(width);
      expect_hand(s, 0, (1 << width) - 1, "saturation");
      pending.push_back(s);
    end

    // All weights -1, both zero codes, zero scale
    s.weight = uniform_weight(2'b11);
    s.shift  = random_field(0, 15);
    s.width  = 4'd9;
    expect_hand(s, 0, 0, "negative sums");
    pending.push_back(s);
    s.weight = uniform_weight(2'b10);
    expect_hand(s, 0, 0, "alternate zero code");
    pending.push_back(s);
    s.activation = random_activation(0);
    s.weight = random_weight(60);
    s.scale = uniform_field(0);
    expect_hand(s, 0, 0, "zero scale");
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
          expect_hand(s, j, hand, "half case");
        end
        pending.push_back(s);
      end
    end
  endtask

  task automatic add_random(input int count);
    stimulus_t s;
    for (int n = 0; n < count; n++) begin
      s.activation = random_activation($urandom_range(0, 3));
      s.weight = random_weight(20 * $urandom_range(0, 3));
      s.scale = random_field(0, 15);
      s.shift = ($urandom_range(0, 1) == 0) ? random_field(0, 15) : random_field(5, 12);
      s.width = 4'($urandom_range(`MT_LW_MIN, `MT_LW_MAX));
      void'(reference(s, 1'b1));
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
      cfg_dense_weight <= s.weight;
      cfg_dense_scale <= s.scale;
      cfg_dense_shift <= s.shift;
      cfg_latent_width <= s.width;
      expected.push_back(reference(s));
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
          for (int j = 0; j < LATENTS; j++) begin
            if (latent[LATENT_W*j+:LATENT_W] !== expected[0][LATENT_W*j+:LATENT_W]) begin
              $error("token %0d latent %0d: got %0d, expected %0d", tokens_checked, j,
                     latent[LATENT_W*j+:LATENT_W], expected[0][LATENT_W*j+:LATENT_W]);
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
    void'($urandom(SEED));
    add_directed();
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
    $display("ACC_W %0d: %0d tokens, random outputs: %0d exactly half, %0d saturated, %0d zero",
             ACC_W, tokens_total, half_cases, saturated, zeros);
    $display("PASS tb_mt_dense_quant");
    $finish;
  end

endmodule
