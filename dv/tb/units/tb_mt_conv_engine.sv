// Unit testbench of the convolution engine
`include "mt_defs.vh"

module tb_mt_conv_engine;

  parameter int ACC_W = 16;
  parameter int SEED = 1;
  parameter int RANDOM_TOKENS = 600;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINE = L + SLOT;
  localparam int FRAC_POS = `MT_TP_FRAC;
  localparam int ACT_POS = `MT_TP_ACT;
  localparam int CELLS = `MT_CELLS;
  localparam int FILTERS = `MT_FILTERS;
  localparam int PLANES = `MT_PLANES;
  localparam int DIM = `MT_PLANE_DIM;
  localparam int KERNEL = `MT_KERNEL;
  localparam int ACTS = `MT_ACTS;
  localparam int FRAC_BITS = CELLS * `MT_FRAC_W;
  localparam int WEIGHT_BITS = `MT_CONV_WEIGHTS * `MT_WEIGHT_W;
  localparam int SHIFT_BITS = FILTERS * `MT_SHIFT_W;
  localparam int ACT_BITS = ACTS * `MT_ACT_W;
  localparam int MAX_GAP = 25;

  typedef struct packed {
    logic [FRAC_BITS-1:0]   fraction;
    logic [WEIGHT_BITS-1:0] weight;
    logic [SHIFT_BITS-1:0]  shift;
  } stimulus_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        start = 1'b0;
  logic      [         LINE:0] line_reg = '0;
  logic      [  FRAC_BITS-1:0] fraction = '0;
  logic      [WEIGHT_BITS-1:0] cfg_conv_weight = '0;
  logic      [ SHIFT_BITS-1:0] cfg_conv_shift = '0;
  logic      [   ACT_BITS-1:0] activation;

  stimulus_t                   pending              [$];
  logic      [   ACT_BITS-1:0] expected             [$];
  int                          tokens_total;
  int                          tokens_checked = 0;
  int                          cycles_checked = 0;
  int                          errors = 0;
  int                          half_cases = 0;
  int                          saturated = 0;
  int                          zeros = 0;

  always #1 clk = ~clk;

  mt_conv_engine #(
      .ACC_W(ACC_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tok_valid(line_reg[L:0]),
      .fraction(fraction),
      .cfg_conv_weight(cfg_conv_weight),
      .cfg_conv_shift(cfg_conv_shift),
      .activation(activation)
  );

  // Reference model

  function automatic int ternary(input logic [1:0] code);
    case (code)
      2'b01:   return 1;
      2'b11:   return -1;
      default: return 0;
    endcase
  endfunction

  function automatic int cell_of(input int plane, input int row, input int col);
    return plane * DIM * DIM + row * DIM + col;
  endfunction

  function automatic logic [ACT_BITS-1:0] reference(input stimulus_t s, input bit count = 1'b0);
    logic [ACT_BITS-1:0] act;
    for (int f = 0; f < FILTERS; f++) begin
      int sh = int'(s.shift[4*f+:4]);
      for (int orow = 0; orow < 2; orow++) begin
        for (int ocol = 0; ocol < 2; ocol++) begin
          longint sum = 0;
          longint pos;
          longint h;
          longint value;
          for (int c = 0; c < PLANES; c++) begin
            for (int kr = 0; kr < KERNEL; kr++) begin
              for (int kq = 0; kq < KERNEL; kq++) begin
                int r = 2 * orow - 1 + kr;
                int q = 2 * ocol - 1 + kq;
                int w = ((3 * f + c) * 3 + kr) * 3 + kq;
                if (r >= 0 && r < DIM && q >= 0 && q < DIM) begin
                  sum += ternary(s.weight[2*w+:2]) * int'(s.fraction[8*cell_of(c, r, q)+:8]);
                end
              end
            end
          end
          pos = (sum > 0) ? sum : 0;
          h = (sh > 0) ? (longint'(1) << (sh - 1)) : 0;
          value = (pos + h) / (longint'(1) << sh);
          if (value > 255) value = 255;
          act[8*(4*f+2*orow+ocol)+:8] = value[7:0];
          if (count) begin
            if (sh > 0 && pos % (longint'(1) << sh) == h) half_cases++;
            if (value == 255) saturated++;
            if (value == 0) zeros++;
          end
        end
      end
    end
    return act;
  endfunction

  // Stimulus helpers

  function automatic logic [FRAC_BITS-1:0] random_fraction(input int style);
    logic [FRAC_BITS-1:0] frac;
    for (int i = 0; i < CELLS; i++) begin
      case (style)
        0: frac[8*i+:8] = 8'($urandom_range(0, 255));
        1: frac[8*i+:8] = 8'($urandom_range(0, 15));
        2: frac[8*i+:8] = ($urandom_range(0, 3) == 0) ? 8'd255 : 8'($urandom_range(0, 255));
        default: frac[8*i+:8] = ($urandom_range(0, 2) == 0) ? 8'($urandom_range(0, 255)) : 8'd0;
      endcase
    end
    return frac;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] uniform_weight(input logic [1:0] code);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < `MT_CONV_WEIGHTS; w++) weight[2*w+:2] = code;
    return weight;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] random_weight(input int plus_bias);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < `MT_CONV_WEIGHTS; w++) begin
      if ($urandom_range(0, 99) < plus_bias) weight[2*w+:2] = 2'b01;
      else weight[2*w+:2] = 2'($urandom_range(0, 3));
    end
    return weight;
  endfunction

  function automatic logic [SHIFT_BITS-1:0] random_shift();
    logic [SHIFT_BITS-1:0] shift;
    for (int f = 0; f < FILTERS; f++) begin
      if ($urandom_range(0, 1) == 0) shift[4*f+:4] = 4'($urandom_range(0, 15));
      else shift[4*f+:4] = 4'($urandom_range(3, 9));
    end
    return shift;
  endfunction

  // A hand-worked result guards the reference itself.
  task automatic expect_hand(input stimulus_t s, input int index, input int value,
                             input string what);
    logic [ACT_BITS-1:0] act;
    act = reference(s);
    if (int'(act[8*index+:8]) != value) begin
      $fatal(1, "reference gives %0d for activation %0d of %s, hand value %0d", act[8*index+:8],
             index, what, value);
    end
  endtask

  task automatic add_directed();
    stimulus_t s;
    int shifts[FILTERS] = '{0, 1, 3, 5, 8, 12, 13, 15};

    // Largest sums: 12, 18, 18 and 27 fractions of 255
    s.fraction = {CELLS{8'd255}};
    s.weight   = uniform_weight(2'b01);
    for (int f = 0; f < FILTERS; f++) s.shift[4*f+:4] = 4'(shifts[f]);
    expect_hand(s, 4 * 3 + 3, 215, "largest sums");
    expect_hand(s, 4 * 4 + 3, 27, "largest sums");
    expect_hand(s, 4 * 3 + 0, 96, "largest sums");
    expect_hand(s, 4 * 5 + 1, 1, "largest sums");
    pending.push_back(s);
    s.weight = uniform_weight(2'b10);
    expect_hand(s, 0, 0, "alternate zero code");
    pending.push_back(s);

    // All weights -1
    s.weight = uniform_weight(2'b11);
    for (int f = 0; f < FILTERS; f++) s.shift[4*f+:4] = 4'd0;
    expect_hand(s, 0, 0, "negative sums");
    pending.push_back(s);
    s.fraction = random_fraction(0);
    s.shift = random_shift();
    pending.push_back(s);

    // One corner cell per token checks the padding
    for (int c = 0; c < PLANES; c++) begin
      for (int corner = 0; corner < 4; corner++) begin
        int r = (corner / 2) * (DIM - 1);
        int q = (corner % 2) * (DIM - 1);
        s.fraction = '0;
        s.fraction[8*cell_of(c, r, q)+:8] = 8'd200;
        s.weight = uniform_weight(2'b01);
        s.shift = '0;
        for (int p = 0; p < 4; p++) begin
          expect_hand(s, 4 * 2 + p, (p == corner) ? 200 : 0, "corner cell");
        end
        pending.push_back(s);
        s.weight = random_weight(0);
        s.shift  = random_shift();
        pending.push_back(s);
      end
    end

    // Exactly half at every shift that can reach it: sum 2^(sh-1) x odd at output (1,1)
    for (int sh = 1; sh <= 13; sh++) begin
      for (int odd = 1; odd <= 3; odd += 2) begin
        int target = (1 << (sh - 1)) * odd;
        for (int below = 0; below < 2; below++) begin
          int remaining = target - below;
          if (target > 27 * 255) continue;
          s.fraction = '0;
          for (int c = 0; c < PLANES; c++) begin
            for (int r = 1; r < DIM; r++) begin
              for (int q = 1; q < DIM; q++) begin
                int part = (remaining > 255) ? 255 : remaining;
                s.fraction[8*cell_of(c, r, q)+:8] = 8'(part);
                remaining -= part;
              end
            end
          end
          s.weight = uniform_weight(2'b01);
          for (int f = 0; f < FILTERS; f++) s.shift[4*f+:4] = 4'(sh);
          expect_hand(s, 4 * 6 + 3, (below != 0) ? (odd - 1) / 2 : (odd + 1) / 2, "half case");
          pending.push_back(s);
        end
      end
    end
  endtask

  task automatic add_random(input int count);
    stimulus_t s;
    for (int n = 0; n < count; n++) begin
      s.fraction = random_fraction($urandom_range(0, 3));
      s.weight = random_weight(20 * $urandom_range(0, 3));
      s.shift = random_shift();
      void'(reference(s, 1'b1));
      pending.push_back(s);
    end
  endtask

  // Token line, as the time base shifts it
  always @(posedge clk) begin
    if (!rst_n) line_reg <= '0;
    else line_reg <= {line_reg[LINE-1:0], start};
  end

  // Fractions and the conv group for each token from position 37; noise outside the window
  always @(posedge clk) begin
    if (line_reg[FRAC_POS-1]) begin
      stimulus_t s;
      s = pending.pop_front();
      fraction <= s.fraction;
      cfg_conv_weight <= s.weight;
      cfg_conv_shift <= s.shift;
      expected.push_back(reference(s));
    end else if (!(|line_reg[ACT_POS-1:FRAC_POS])) begin
      fraction <= random_fraction(0);
    end
  end

  // Every cycle of the validity window
  always @(negedge clk) begin
    if (rst_n && |line_reg[ACT_POS+SLOT-1:ACT_POS]) begin
      if (expected.size() == 0) begin
        $fatal(1, "token in the activation window with no expected result");
      end
      if (activation !== expected[0]) begin
        errors++;
        if (errors <= 10) begin
          for (int a = 0; a < ACTS; a++) begin
            if (activation[8*a+:8] !== expected[0][8*a+:8]) begin
              $error("token %0d activation %0d: got %0d, expected %0d", tokens_checked, a,
                     activation[8*a+:8], expected[0][8*a+:8]);
            end
          end
        end
      end
      cycles_checked++;
      if (line_reg[ACT_POS+SLOT-1]) begin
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
    $display("PASS tb_mt_conv_engine");
    $finish;
  end

endmodule
