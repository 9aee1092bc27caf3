// Unit testbench of the convolution engine, both topologies, at sum widths 14, 16 and 24
`include "mt_defs.vh"

module tb_mt_conv_engine;

  parameter int SEED = 1;
  parameter int RANDOM_TOKENS = 1200;

  localparam int WIDTHS = 3;
  localparam int ACC_WIDTHS[WIDTHS] = '{14, 16, 24};
  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINE = L + SLOT;
  localparam int FRAC_POS = `MT_TP_FRAC;
  localparam int ACT_POS = `MT_TP_ACT;
  localparam int CELLS = `MT_CELLS;
  localparam int FILTERS = `MT_FILTERS;
  localparam int FILTERS_B = `MT_FILTERS_B;
  localparam int PLANES = `MT_PLANES;
  localparam int DIM = `MT_PLANE_DIM;
  localparam int KERNEL = `MT_KERNEL;
  localparam int ACTS = `MT_ACTS;
  localparam int ACTS_B = `MT_ACTS_B;
  localparam int WEIGHTS_A = `MT_CONV_WEIGHTS;
  localparam int WEIGHTS_B = `MT_CONV_WEIGHTS_B;
  localparam int FRAC_BITS = CELLS * `MT_FRAC_W;
  localparam int WEIGHT_BITS = WEIGHTS_A * `MT_WEIGHT_W;
  localparam int SHIFT_BITS = FILTERS * `MT_SHIFT_W;
  localparam int ACT_BITS = ACTS * `MT_ACT_W;
  localparam int MAX_GAP = 25;
  localparam int DIGITS = 5;

  typedef struct packed {
    logic                   topology_b;
    logic [FRAC_BITS-1:0]   fraction;
    logic [WEIGHT_BITS-1:0] weight;
    logic [SHIFT_BITS-1:0]  shift;
  } stimulus_t;

  typedef logic [WIDTHS-1:0][ACT_BITS-1:0] result_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        start = 1'b0;
  logic      [         LINE:0] line_reg = '0;
  logic      [  FRAC_BITS-1:0] fraction = '0;
  logic      [WEIGHT_BITS-1:0] cfg_conv_weight = '0;
  logic      [ SHIFT_BITS-1:0] cfg_conv_shift = '0;
  logic                        cfg_conv_topology = 1'b0;
  result_t                     activation;

  stimulus_t                   pending                  [     $];
  result_t                     expected                 [     $];
  int                          tokens_total;
  int                          tokens_checked = 0;
  int                          cycles_checked = 0;
  int                          errors = 0;
  int                          tokens_b = 0;
  int                          half_cases = 0;
  int                          saturated = 0;
  int                          zeros = 0;
  int                          clamp_low                [WIDTHS];
  int                          clamp_high               [WIDTHS];
  // Booth digit counts, [0] low and [1] high digit, value + 2
  int                          digit_seen               [     2] [DIGITS];
  int                          switches_close = 0;
  logic                        last_topology = 1'b0;
  int                          last_start = -100;
  int                          cycle = 0;

  always #1 clk = ~clk;

  for (genvar width = 0; width < WIDTHS; width++) begin : g_width
    mt_conv_engine #(
        .ACC_W(ACC_WIDTHS[width])
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .tok_valid(line_reg[L:0]),
        .fraction(fraction),
        .cfg_conv_weight(cfg_conv_weight),
        .cfg_conv_shift(cfg_conv_shift),
        .cfg_conv_topology(cfg_conv_topology),
        .activation(activation[width])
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

  function automatic int weight_value(input stimulus_t s, input int w);
    if (s.topology_b) return int'($signed(s.weight[4*w+:4]));
    return ternary(s.weight[2*w+:2]);
  endfunction

  function automatic int weight_index(input int f, input int c, input int kr, input int kq);
    return ((3 * f + c) * 3 + kr) * 3 + kq;
  endfunction

  function automatic int cell_of(input int plane, input int row, input int col);
    return plane * DIM * DIM + row * DIM + col;
  endfunction

  function automatic longint exact_sum(input stimulus_t s, input int f, input int orow,
                                       input int ocol);
    longint sum = 0;
    for (int c = 0; c < PLANES; c++) begin
      for (int kr = 0; kr < KERNEL; kr++) begin
        for (int kq = 0; kq < KERNEL; kq++) begin
          int r = 2 * orow - 1 + kr;
          int q = 2 * ocol - 1 + kq;
          if (r >= 0 && r < DIM && q >= 0 && q < DIM) begin
            sum += weight_value(s, weight_index(f, c, kr, kq)) *
                int'(s.fraction[8*cell_of(c, r, q)+:8]);
          end
        end
      end
    end
    return sum;
  endfunction

  function automatic longint clamp(input longint value, input int acc_w);
    longint low = -(longint'(1) << (acc_w - 1));
    longint high = (longint'(1) << (acc_w - 1)) - 1;
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int activation_of(input longint sum, input int sh);
    longint positive = (sum > 0) ? sum : 0;
    longint h = (sh > 0) ? (longint'(1) << (sh - 1)) : 0;
    longint value = (positive + h) / (longint'(1) << sh);
    return (value > 255) ? 255 : int'(value);
  endfunction

  function automatic result_t reference(input stimulus_t s);
    result_t act = '0;
    int filters = s.topology_b ? FILTERS_B : FILTERS;
    for (int f = 0; f < filters; f++) begin
      int sh = int'(s.shift[4*f+:4]);
      for (int orow = 0; orow < 2; orow++) begin
        for (int ocol = 0; ocol < 2; ocol++) begin
          longint sum = exact_sum(s, f, orow, ocol);
          for (int width = 0; width < WIDTHS; width++) begin
            act[width][8*(4*f+2*orow+ocol)+:8] =
                8'(activation_of(clamp(sum, ACC_WIDTHS[width]), sh));
          end
        end
      end
    end
    return act;
  endfunction

  // Radix-4 Booth digits of a 4-bit weight, w = 4 high + low
  function automatic void booth(input logic [3:0] code, output int high, output int low);
    low  = -2 * int'(code[1]) + int'(code[0]);
    high = -2 * int'(code[3]) + int'(code[2]) + int'(code[1]);
  endfunction

  // Outcome counts of the tokens applied
  function automatic void tally(input stimulus_t s);
    int filters = s.topology_b ? FILTERS_B : FILTERS;
    if (s.topology_b) begin
      tokens_b++;
      for (int w = 0; w < WEIGHTS_B; w++) begin
        int high;
        int low;
        booth(s.weight[4*w+:4], high, low);
        digit_seen[0][low+2]++;
        digit_seen[1][high+2]++;
      end
    end
    for (int f = 0; f < filters; f++) begin
      int sh = int'(s.shift[4*f+:4]);
      for (int p = 0; p < 4; p++) begin
        longint sum = exact_sum(s, f, p / 2, p % 2);
        longint positive = (sum > 0) ? sum : 0;
        int value = activation_of(sum, sh);
        for (int width = 0; width < WIDTHS; width++) begin
          if (clamp(sum, ACC_WIDTHS[width]) > sum) clamp_low[width]++;
          if (clamp(sum, ACC_WIDTHS[width]) < sum) clamp_high[width]++;
        end
        if (sh > 0 && positive % (longint'(1) << sh) == (longint'(1) << (sh - 1))) half_cases++;
        if (value == 255) saturated++;
        if (value == 0) zeros++;
      end
    end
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
    for (int w = 0; w < WEIGHTS_A; w++) weight[2*w+:2] = code;
    return weight;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] random_weight(input int plus_bias);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < WEIGHTS_A; w++) begin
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

  function automatic logic [WEIGHT_BITS-1:0] alternating_nibble(input int even, input int odd);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < WEIGHTS_B; w++) weight[4*w+:4] = 4'((w % 2 == 0) ? even : odd);
    return weight;
  endfunction

  // Style 0 draws every code alike, 1 leans to positive weights, 2 leaves most weights zero
  function automatic logic [WEIGHT_BITS-1:0] random_nibble(input int style);
    logic [WEIGHT_BITS-1:0] weight;
    for (int w = 0; w < WEIGHTS_B; w++) begin
      case (style)
        0: weight[4*w+:4] = 4'($urandom_range(0, 15));
        1:
        weight[4*w+:4] = ($urandom_range(0, 2) == 0) ? 4'($urandom_range(0, 15)) :
            4'($urandom_range(0, 7));
        default: weight[4*w+:4] = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'd0;
      endcase
    end
    return weight;
  endfunction

  function automatic logic [SHIFT_BITS-1:0] random_shift(input bit topology_b);
    logic [SHIFT_BITS-1:0] shift;
    for (int f = 0; f < FILTERS; f++) begin
      if ($urandom_range(0, 1) == 0) shift[4*f+:4] = 4'($urandom_range(0, 15));
      else if (topology_b) shift[4*f+:4] = 4'($urandom_range(5, 12));
      else shift[4*f+:4] = 4'($urandom_range(3, 9));
    end
    return shift;
  endfunction

  function automatic logic [SHIFT_BITS-1:0] same_shift(input int sh);
    logic [SHIFT_BITS-1:0] shift;
    for (int f = 0; f < FILTERS; f++) shift[4*f+:4] = 4'(sh);
    return shift;
  endfunction

  // Hand-worked results guard the reference itself. Each names the token pushed next and
  // is checked once the directed tokens are listed, so the reference has one caller here.
  typedef struct {
    int    token;
    int    width;
    int    index;
    int    value;
    string what;
  } hand_t;

  hand_t hand_checks[$];

  task automatic expect_hand(input int width, input int index, input int value, input string what);
    hand_t check;
    check.token = pending.size();
    check.width = width;
    check.index = index;
    check.value = value;
    check.what  = what;
    hand_checks.push_back(check);
  endtask

  task automatic expect_hand_all(input int index, input int value, input string what);
    for (int width = 0; width < WIDTHS; width++) expect_hand(width, index, value, what);
  endtask

  task automatic check_hand();
    foreach (hand_checks[n]) begin
      result_t act;
      int width = hand_checks[n].width;
      int index = hand_checks[n].index;
      act = reference(pending[hand_checks[n].token]);
      if (int'(act[width][8*index+:8]) != hand_checks[n].value) begin
        $fatal(1, "reference gives %0d for activation %0d of %s at ACC_W %0d, hand value %0d",
               act[width][8*index+:8], index, hand_checks[n].what, ACC_WIDTHS[width],
               hand_checks[n].value);
      end
    end
  endtask

  task automatic add_directed_a();
    stimulus_t s;
    int shifts[FILTERS] = '{0, 1, 3, 5, 8, 12, 13, 15};
    s.topology_b = 1'b0;

    // Largest sums: 12, 18, 18 and 27 fractions of 255
    s.fraction = {CELLS{8'd255}};
    s.weight = uniform_weight(2'b01);
    for (int f = 0; f < FILTERS; f++) s.shift[4*f+:4] = 4'(shifts[f]);
    expect_hand_all(4 * 3 + 3, 215, "largest sums");
    expect_hand_all(4 * 4 + 3, 27, "largest sums");
    expect_hand_all(4 * 3 + 0, 96, "largest sums");
    expect_hand_all(4 * 5 + 1, 1, "largest sums");
    pending.push_back(s);
    s.weight = uniform_weight(2'b10);
    expect_hand_all(0, 0, "alternate zero code");
    pending.push_back(s);

    // All weights -1
    s.weight = uniform_weight(2'b11);
    s.shift  = '0;
    expect_hand_all(0, 0, "negative sums");
    pending.push_back(s);
    s.fraction = random_fraction(0);
    s.shift = random_shift(1'b0);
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
          expect_hand_all(4 * 2 + p, (p == corner) ? 200 : 0, "corner cell");
        end
        pending.push_back(s);
        s.weight = random_weight(0);
        s.shift  = random_shift(1'b0);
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
          s.shift  = same_shift(sh);
          expect_hand_all(4 * 6 + 3, (below != 0) ? (odd - 1) / 2 : (odd + 1) / 2, "half case");
          pending.push_back(s);
        end
      end
    end
  endtask

  task automatic add_directed_b();
    stimulus_t s;
    int index;
    s.topology_b = 1'b1;

    // Byte 0x0400 of the register map example: W[0][0][0][0] = -8, W[0][0][0][1] = +7.
    // Output (1,1) reads them at cells (0,1,1) and (0,1,2): 7 x 30 - 8 x 10 = 130.
    s.weight = '0;
    s.weight[7:0] = 8'h78;
    s.fraction = '0;
    s.fraction[8*cell_of(0, 1, 1)+:8] = 8'd10;
    s.fraction[8*cell_of(0, 1, 2)+:8] = 8'd30;
    s.shift = '0;
    expect_hand_all(3, 130, "register map example");
    expect_hand_all(2, 0, "register map example");
    pending.push_back(s);
    // The same cells swapped: 7 x 10 - 8 x 30 = -170
    s.fraction[8*cell_of(0, 1, 1)+:8] = 8'd30;
    s.fraction[8*cell_of(0, 1, 2)+:8] = 8'd10;
    expect_hand_all(3, 0, "register map example swapped");
    pending.push_back(s);

    // A -8 term on a fraction of 255 is -2,040, with +7 on two more cells of 255:
    // 2 x 1,785 - 2,040 = 1,530, and (1,530 + 4) / 8 = 191 at output (0,0)
    s.fraction = {CELLS{8'd255}};
    s.weight = '0;
    s.weight[4*weight_index(0, 0, 1, 1)+:4] = 4'(-8);
    s.weight[4*weight_index(0, 1, 1, 1)+:4] = 4'd7;
    s.weight[4*weight_index(0, 2, 1, 1)+:4] = 4'd7;
    s.shift = same_shift(3);
    expect_hand_all(0, 191, "one -8 term on 255");
    pending.push_back(s);
    // The -8 term alone leaves -2,040, which must not come out positive
    s.weight[4*weight_index(0, 1, 1, 1)+:4] = 4'd0;
    s.weight[4*weight_index(0, 2, 1, 1)+:4] = 4'd0;
    s.shift = '0;
    expect_hand_all(0, 0, "one -8 term on 255 alone");
    pending.push_back(s);

    // Every weight -8 on fractions of 255: -55,080 at output (1,1), which a 16-bit sum would
    // wrap to +10,456, and -24,480 at (0,0), which a 14-bit sum would wrap to -8,096
    s.weight = uniform_nibble(-8);
    for (int p = 0; p < ACTS_B; p++) expect_hand_all(p, 0, "every weight -8 on 255");
    pending.push_back(s);
    s.shift = same_shift(8);
    pending.push_back(s);
    s.fraction = random_fraction(0);
    pending.push_back(s);

    // Five -8 weights of output (0,0) on 255: -10,200, which a 14-bit sum would wrap to +6,184
    s.fraction = {CELLS{8'd255}};
    s.weight   = '0;
    for (int c = 0; c < PLANES; c++) s.weight[4*weight_index(0, c, 1, 1)+:4] = 4'(-8);
    s.weight[4*weight_index(0, 0, 2, 2)+:4] = 4'(-8);
    s.weight[4*weight_index(0, 1, 2, 2)+:4] = 4'(-8);
    s.shift = '0;
    expect_hand_all(0, 0, "sum of -10,200");
    pending.push_back(s);

    // Every weight +7 on fractions of 255, shift 8: 21,420 at (0,0), 32,130 at (0,1),
    // 48,195 at (1,1), clamped to 8,191 at ACC_W 14 and 32,767 at ACC_W 16
    s.weight = uniform_nibble(7);
    s.shift  = same_shift(8);
    expect_hand(0, 0, 32, "every weight +7");
    expect_hand(1, 0, 84, "every weight +7");
    expect_hand(2, 0, 84, "every weight +7");
    expect_hand(0, 1, 32, "every weight +7");
    expect_hand(1, 1, 126, "every weight +7");
    expect_hand(2, 1, 126, "every weight +7");
    expect_hand(0, 3, 32, "every weight +7");
    expect_hand(1, 3, 128, "every weight +7");
    expect_hand(2, 3, 188, "every weight +7");
    pending.push_back(s);
    s.shift = same_shift(15);
    expect_hand(0, 3, 0, "every weight +7");
    expect_hand(1, 3, 1, "every weight +7");
    expect_hand(2, 3, 1, "every weight +7");
    pending.push_back(s);
    s.shift = '0;
    expect_hand_all(3, 255, "every weight +7");
    pending.push_back(s);
    s.fraction = random_fraction(0);
    s.shift = random_shift(1'b1);
    pending.push_back(s);

    // Alternating signs along the weight index
    s.fraction = {CELLS{8'd255}};
    s.weight = alternating_nibble(7, -8);
    s.shift = same_shift(4);
    pending.push_back(s);
    s.weight = alternating_nibble(-8, 7);
    pending.push_back(s);
    for (int n = 0; n < 8; n++) begin
      int magnitude = $urandom_range(1, 8);
      s.fraction = random_fraction(n % 4);
      s.weight = (n % 2 == 0) ? alternating_nibble(magnitude - 1, -magnitude) :
          alternating_nibble(-magnitude, magnitude - 1);
      s.shift = random_shift(1'b1);
      pending.push_back(s);
    end

    // Each filter on its own, with its own shift, at its activation index
    for (int f = 0; f < FILTERS_B; f++) begin
      s.fraction = {CELLS{8'd50}};
      s.weight   = '0;
      for (int c = 0; c < PLANES; c++) begin
        for (int kr = 0; kr < KERNEL; kr++) begin
          for (int kq = 0; kq < KERNEL; kq++) s.weight[4*weight_index(f, c, kr, kq)+:4] = 4'(f + 1);
        end
      end
      s.shift = same_shift(0);
      s.shift[4*f+:4] = 4'd6;
      // 27 x 50 x (f + 1) at (1,1), shifted by 6 with rounding
      index = 4 * f + 3;
      expect_hand_all(index, (1350 * (f + 1) + 32) / 64, "filter alone");
      pending.push_back(s);
    end
  endtask

  task automatic add_random(input int count);
    stimulus_t s;
    for (int n = 0; n < count; n++) begin
      s.topology_b = 1'($urandom_range(0, 1));
      s.fraction   = random_fraction($urandom_range(0, 3));
      if (s.topology_b) s.weight = random_nibble($urandom_range(0, 2));
      else s.weight = random_weight(20 * $urandom_range(0, 3));
      s.shift = random_shift(s.topology_b);
      pending.push_back(s);
    end
  endtask

  // Token line, as the time base shifts it
  always @(posedge clk) begin
    if (!rst_n) line_reg <= '0;
    else line_reg <= {line_reg[LINE-1:0], start};
  end

  // Fractions and the conv group for each token from position 37, as a commit at that
  // position would load them; noise on the fractions outside the window
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (line_reg[FRAC_POS-1]) begin
      stimulus_t s;
      s = pending.pop_front();
      fraction <= s.fraction;
      cfg_conv_weight <= s.weight;
      cfg_conv_shift <= s.shift;
      cfg_conv_topology <= s.topology_b;
      expected.push_back(reference(s));
      tally(s);
      if (s.topology_b != last_topology && cycle - last_start == SLOT) switches_close++;
      last_topology <= s.topology_b;
      last_start <= cycle;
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
      for (int width = 0; width < WIDTHS; width++) begin
        if (activation[width] !== expected[0][width]) begin
          errors++;
          if (errors <= 10) begin
            for (int a = 0; a < ACTS; a++) begin
              if (activation[width][8*a+:8] !== expected[0][width][8*a+:8]) begin
                $error("ACC_W %0d token %0d activation %0d: got %0d, expected %0d",
                       ACC_WIDTHS[width], tokens_checked, a, activation[width][8*a+:8],
                       expected[0][width][8*a+:8]);
              end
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

  // Every outcome the test plan names must have been reached
  task automatic check_reached();
    string names[DIGITS] = '{"-2", "-1", "0", "+1", "+2"};
    // A low digit reads bits 1 and 0 with a zero below, so it is never +2.
    for (int position = 0; position < 2; position++) begin
      for (int value = 0; value < DIGITS; value++) begin
        if (digit_seen[position][value] == 0 && !(position == 0 && value == DIGITS - 1)) begin
          $fatal(1, "no %s digit %s applied", (position == 0) ? "low" : "high", names[value]);
        end
      end
    end
    for (int width = 0; width < WIDTHS; width++) begin
      if (ACC_WIDTHS[width] <= 16 && (clamp_low[width] == 0 || clamp_high[width] == 0)) begin
        $fatal(1, "ACC_W %0d: clamp below %0d times, above %0d times", ACC_WIDTHS[width],
               clamp_low[width], clamp_high[width]);
      end
    end
    if (switches_close == 0) $fatal(1, "no topology change between tokens one slot apart");
  endtask

  initial begin
    int gap;
    void'($urandom(SEED));
    for (int code = 0; code < 16; code++) begin
      int high;
      int low;
      booth(4'(code), high, low);
      if (4 * high + low != int'($signed(4'(code)))) begin
        $fatal(1, "Booth digits %0d and %0d do not make code %0d", high, low, code);
      end
    end
    add_directed_a();
    add_directed_b();
    check_hand();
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
    check_reached();
    $display("%0d tokens, %0d in topology B, %0d topology changes one slot apart", tokens_total,
             tokens_b, switches_close);
    $display("outputs: %0d exactly half, %0d saturated, %0d zero", half_cases, saturated, zeros);
    for (int width = 0; width < WIDTHS; width++) begin
      $display("ACC_W %0d: %0d sums clamped below, %0d above", ACC_WIDTHS[width], clamp_low[width],
               clamp_high[width]);
    end
    for (int position = 0; position < 2; position++) begin
      string name;
      name = (position == 0) ? "low" : "high";
      $display("%s digits -2 to +2: %0d %0d %0d %0d %0d", name, digit_seen[position][0],
               digit_seen[position][1], digit_seen[position][2], digit_seen[position][3],
               digit_seen[position][4]);
    end
    $display("PASS tb_mt_conv_engine");
    $finish;
  end

endmodule
