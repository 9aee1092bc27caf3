// Unit testbench of the best-choice sorter and the super-trigger-cell and repeater paths, with the
// packer placing their payloads
`include "mt_defs.vh"

module tb_mt_best_choice;

  parameter int SEED = 1;
  parameter int RANDOM_TOKENS = 600;

  localparam int MAX_LINKS = 13;
  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINE = L + SLOT;
  localparam int POS_CELLS = `MT_TP_CELLS;
  localparam int POS_IN = `MT_TP_ENERGY;
  localparam int POS_OUT = `MT_TP_SEL_PAYLOAD;
  localparam int PACK_POS = `MT_TP_PACK;
  localparam int CELLS = `MT_CELLS;
  localparam int ENERGY_W = `MT_ENERGY_W;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int CODE_W = `MT_CODE_W;
  localparam int SCODE_W = `MT_SCODE_W;
  localparam int GROUPS = `MT_STCS;
  localparam int FIELD_W = `MT_STC_FIELD_W;
  localparam int STC_W = `MT_STC_PAYLOAD_W;
  localparam int RAW_W = `MT_RAW_PAYLOAD_W;
  localparam int PAIRS = `MT_BC_N_MAX;
  localparam int PAIR_W = `MT_BC_PAIR_W;
  localparam int LINK_W = `MT_LINK_W;
  localparam int FRAME_W = MAX_LINKS * LINK_W;
  localparam int FIELDS = `MT_FIELDS;
  localparam int START_W = `MT_START_W;
  localparam int MAX_ENERGY = 491_280;
  localparam int TOP_ENERGY = (1 << ENERGY_W) - 1;
  localparam int MAX_GAP = 25;

  // Frame layout: payload at bit 0 with P = 340 and the header at 344, on eleven links
  localparam int CAPACITY = 340;
  localparam int HEADER_START = 344;
  localparam int OUT_LINKS = 11;
  localparam logic [7:0] HEADER = 8'h5A;
  localparam logic [31:0] IDLE_WORD = 32'hFFFF_FFFF;

  typedef logic [CELLS*ENERGY_W-1:0] energies_t;
  typedef logic [PAIRS*PAIR_W-1:0] pairs_t;
  typedef logic [STC_W-1:0] fields_t;
  typedef logic [RAW_W-1:0] codes_t;
  typedef logic [FRAME_W-1:0] frame_t;

  typedef struct {
    energies_t  energies;
    codes_t     codes;
    logic [2:0] mode;
    logic [4:0] bc_n;
    string      name;
  } crossing_t;

  typedef struct {
    pairs_t  pairs;
    fields_t fields;
    codes_t  codes;
    string   name;
  } result_t;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           start = 1'b0;
  logic      [            LINE:0] line_reg = '0;
  energies_t                      energy = '0;
  codes_t                         cell_code = '0;
  logic      [               2:0] cfg_mode = `MT_MODE_BEST_CHOICE;
  logic      [               4:0] cfg_bc_n = 5'd16;
  pairs_t                         bc_payload;
  fields_t                        stc_payload;
  codes_t                         raw_payload;
  frame_t                         m_link_data;
  logic                           m_link_strobe;
  logic                           frame_training;
  logic                           upset;
  logic      [FIELDS*START_W-1:0] field_start;
  logic      [        FIELDS-1:0] field_enable;

  crossing_t                      pending                         [      $];
  crossing_t                      coded                           [      $];
  crossing_t                      packing                         [      $];
  result_t                        expected_results                [      $];
  frame_t                         expected_frames                 [      $];
  int                             tokens_total;
  int                             pairs_checked = 0;
  int                             frames_checked = 0;
  int                             errors = 0;
  int                             n_count                         [PAIRS+1];
  int                             mode_count                      [      8];

  always #1 clk = ~clk;

  mt_best_choice dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .tok_valid (line_reg[L:0]),
      .energy    (energy),
      .bc_payload(bc_payload)
  );

  mt_stc_repeater u_stc_repeater (
      .clk        (clk),
      .rst_n      (rst_n),
      .tok_valid  (line_reg[L:0]),
      .cell_code  (cell_code),
      .energy     (energy),
      .stc_payload(stc_payload),
      .raw_payload(raw_payload)
  );

  mt_packer #(
      .MAX_LINKS(MAX_LINKS)
  ) u_packer (
      .clk             (clk),
      .rst_n           (rst_n),
      .tok_valid       (line_reg[L:0]),
      .pack_strobe_err (1'b0),
      .pack_link_err   (1'b0),
      .pack_train      (1'b0),
      .crossing_number (12'd0),
      .module_sum      (25'd0),
      .zero_sum        (1'b0),
      .latent          ('0),
      .bc_payload      (bc_payload),
      .stc_payload     (stc_payload),
      .raw_payload     (raw_payload),
      .buf_payload     ('0),
      .buf_pointer     (`MT_POINTER_NONE),
      .buf_trunc       (1'b0),
      .buf_record      (1'b0),
      .buf_record_cut  (1'b0),
      .upset_report    ('0),
      .cfg_mode        (cfg_mode),
      .cfg_latent_width(4'd5),
      .cfg_bc_n        (cfg_bc_n),
      .cfg_out_links   (4'(OUT_LINKS)),
      .cfg_train_count (8'd0),
      .cfg_header      (HEADER),
      .cfg_idle_word   (IDLE_WORD),
      .cfg_train_word  (32'h0),
      .cfg_field_start (field_start),
      .cfg_field_enable(field_enable),
      .cfg_payload_cap (9'(CAPACITY)),
      .m_link_data     (m_link_data),
      .m_link_strobe   (m_link_strobe),
      .frame_training  (frame_training),
      .upset           (upset)
  );

  always_comb begin
    field_start = '0;
    field_enable = '0;
    field_start[`MT_FIELD_HEADER*START_W+:START_W] = 9'(HEADER_START);
    field_enable[`MT_FIELD_HEADER] = 1'b1;
    field_start[`MT_FIELD_PAYLOAD*START_W+:START_W] = '0;
    field_enable[`MT_FIELD_PAYLOAD] = 1'b1;
  end

  // Reference

  // Energy code of the specification: E below 8 as is, otherwise exponent b - 2 and the three
  // bits below the leading one b, saturating to 0x7F above exponent 15
  function automatic logic [ECODE_W-1:0] energy_code(input int value);
    int lead = 0;
    if (value < 8) return ECODE_W'(value);
    while ((value >> (lead + 1)) != 0) lead++;
    if (lead - 2 > 15) return 7'h7F;
    return ECODE_W'(((lead - 2) << 3) | ((value >> (lead - 3)) - 8));
  endfunction

  function automatic int energy_of(input energies_t energies, input int i);
    return int'(energies[i*ENERGY_W+:ENERGY_W]);
  endfunction

  // Insertion sort by descending energy. A cell goes in front of the first cell of strictly
  // smaller energy, so equal energies keep ascending address order.
  function automatic pairs_t reference_pairs(input energies_t energies);
    int order[$];
    pairs_t pairs;
    for (int i = 0; i < CELLS; i++) begin
      int place = order.size();
      for (int k = 0; k < order.size(); k++) begin
        if (energy_of(energies, order[k]) < energy_of(energies, i)) begin
          place = k;
          break;
        end
      end
      order.insert(place, i);
    end
    for (int r = 0; r < PAIRS; r++) begin
      pairs[r*PAIR_W+:PAIR_W] = {energy_code(energy_of(energies, order[r])), 6'(order[r])};
    end
    return pairs;
  endfunction

  // Sum code of the specification, with a 5-bit exponent
  function automatic logic [SCODE_W-1:0] sum_code(input int value);
    int lead = 0;
    if (value < 8) return SCODE_W'(value);
    while ((value >> (lead + 1)) != 0) lead++;
    return SCODE_W'(((lead - 2) << 3) | ((value >> (lead - 3)) - 8));
  endfunction

  // Group k: plane k / 4, rows 2 ((k mod 4) / 2) and the next, columns 2 (k mod 2) and the next
  function automatic fields_t reference_fields(input energies_t energies);
    fields_t fields;
    for (int k = 0; k < GROUPS; k++) begin
      int plane = k / 4;
      int row = 2 * ((k % 4) / 2);
      int column = 2 * (k % 2);
      int sum = 0;
      int largest = 0;
      int position = 0;
      for (int dr = 0; dr < 2; dr++) begin
        for (int dc = 0; dc < 2; dc++) begin
          int e = energy_of(energies, 16 * plane + 4 * (row + dr) + column + dc);
          sum += e;
          if (e > largest || (dr == 0 && dc == 0)) begin
            largest  = e;
            position = 2 * dr + dc;
          end
        end
      end
      fields[k*FIELD_W+:FIELD_W] = {2'(position), sum_code(sum)};
    end
    return fields;
  endfunction

  // Frame: the payload of width W, zero up to P, idle above, header at 344
  function automatic frame_t reference_frame(input crossing_t c, input result_t r);
    frame_t frame;
    int width;
    logic [RAW_W-1:0] payload = '0;
    case (c.mode)
      `MT_MODE_BEST_CHOICE: begin
        width = PAIR_W * int'(c.bc_n);
        payload[PAIRS*PAIR_W-1:0] = r.pairs;
      end
      `MT_MODE_STC: begin
        width = STC_W;
        payload[STC_W-1:0] = r.fields;
      end
      default: begin
        width   = RAW_W;
        payload = r.codes;
      end
    endcase
    for (int b = 0; b < FRAME_W; b++) frame[b] = IDLE_WORD[b%LINK_W];
    for (int b = 0; b < CAPACITY; b++) frame[b] = (b < width) ? payload[b] : 1'b0;
    frame[HEADER_START+:8] = HEADER;
    return frame;
  endfunction

  // Hand-worked values guard the reference itself
  task automatic check_reference();
    energies_t energies = '0;
    pairs_t pairs;
    if (energy_code(
            0
        ) !== 7'h00 || energy_code(
            7
        ) !== 7'h07 || energy_code(
            8
        ) !== 7'h08 || energy_code(
            1000
        ) !== 7'h3F || energy_code(
            131_071
        ) !== 7'h77 || energy_code(
            131_072
        ) !== 7'h78 || energy_code(
            262_143
        ) !== 7'h7F || energy_code(
            MAX_ENERGY
        ) !== 7'h7F) begin
      $fatal(1, "reference energy code differs from the hand values");
    end

    // Cells 5 and 9 tie at 1000 above cell 40 at 999, all others zero
    energies[5*ENERGY_W+:ENERGY_W] = 19'd1000;
    energies[9*ENERGY_W+:ENERGY_W] = 19'd1000;
    energies[40*ENERGY_W+:ENERGY_W] = 19'd999;
    pairs = reference_pairs(energies);
    if (pairs[0+:PAIR_W] !== {7'h3F, 6'd5} || pairs[PAIR_W+:PAIR_W] !== {7'h3F, 6'd9} ||
        pairs[2*PAIR_W+:PAIR_W] !== {7'h3F, 6'd40} || pairs[3*PAIR_W+:PAIR_W] !== {7'h00, 6'd0} ||
        pairs[15*PAIR_W+:PAIR_W] !== {7'h00, 6'd14}) begin
      $fatal(1, "reference sort differs from the hand-worked case");
    end

    // Group 0 holds cells 0, 1, 4 and 5, group 3 cells 10, 11, 14 and 15. Cells 1 and 4 tie at
    // 300 over cell 0 at 200, sum 800 (b 9, e 7, m 4). Cell 15 at 5 is alone in group 3.
    energies = '0;
    energies[0*ENERGY_W+:ENERGY_W] = 19'd200;
    energies[1*ENERGY_W+:ENERGY_W] = 19'd300;
    energies[4*ENERGY_W+:ENERGY_W] = 19'd300;
    energies[15*ENERGY_W+:ENERGY_W] = 19'd5;
    if (reference_fields(
            energies
        ) !== {{8{10'h000}}, {2'd3, 8'h05}, 10'h000, 10'h000, {2'd1, 8'h3C}}) begin
      $fatal(1, "reference super-trigger-cell fields differ from the hand-worked case");
    end
    if (sum_code(23_581_440) !== 8'hB3 || sum_code(1_965_120) !== 8'h96) begin
      $fatal(1, "reference sum code differs from the hand values");
    end
  endtask

  // Stimulus

  function automatic energies_t fill(input int style, input int value);
    energies_t energies;
    int pool[3];
    for (int k = 0; k < 3; k++) pool[k] = $urandom_range(0, MAX_ENERGY);
    for (int i = 0; i < CELLS; i++) begin
      int e;
      case (style)
        0: e = value;
        1: e = $urandom_range(0, MAX_ENERGY);
        2: e = pool[$urandom_range(0, 2)];
        3: e = $urandom_range(0, 3);
        4: e = $urandom_range(0, 15) << $urandom_range(0, 15);
        5: e = i;
        6: e = CELLS - 1 - i;
        default: e = ($urandom_range(0, 3) == 0) ? $urandom_range(0, MAX_ENERGY) : value;
      endcase
      energies[i*ENERGY_W+:ENERGY_W] = ENERGY_W'(e);
    end
    return energies;
  endfunction

  // Random input codes, with whole links at zero as the aligner gives for a link that does not
  // deliver
  function automatic codes_t random_codes();
    codes_t codes;
    for (int link = 0; link < `MT_IN_LINKS; link++) begin
      bit dead = ($urandom_range(0, 5) == 0);
      for (int lane = 0; lane < 4; lane++) begin
        codes[(4*link+lane)*CODE_W+:CODE_W] = dead ? 7'h00 : 7'($urandom);
      end
    end
    return codes;
  endfunction

  task automatic add(input energies_t energies, input int bc_n, input string name);
    crossing_t c;
    c.energies = energies;
    c.codes = random_codes();
    c.bc_n = 5'(bc_n);
    c.name = name;
    case ($urandom_range(
        0, 3
    ))
      0: c.mode = `MT_MODE_STC;
      1: c.mode = `MT_MODE_REPEATER;
      default: c.mode = `MT_MODE_BEST_CHOICE;
    endcase
    pending.push_back(c);
  endtask

  task automatic add_directed();
    int choices[3] = '{1, 8, 16};
    energies_t energies;
    foreach (choices[k]) begin
      add(fill(0, 0), choices[k], "all zero");
      add(fill(0, MAX_ENERGY), choices[k], "all at the largest energy");
      add(fill(0, TOP_ENERGY), choices[k], "all at 2^19 - 1");
      add(fill(0, $urandom_range(1, MAX_ENERGY)), choices[k], "all equal");
      add(fill(2, 0), choices[k], "three values");
      add(fill(3, 0), choices[k], "values 0 to 3");
      add(fill(5, 0), choices[k], "ascending");
      add(fill(6, 0), choices[k], "descending");
      add(fill(7, 1000), choices[k], "one value with a few others");
      add(fill(1, 0), choices[k], "random");
    end

    // Ties across the rank 16 boundary: cells 30 to 47 equal and above the rest
    energies = fill(3, 0);
    for (int i = 30; i < CELLS; i++) energies[i*ENERGY_W+:ENERGY_W] = 19'd500;
    add(energies, 16, "18 equal cells on top");

    // Code boundaries
    energies = fill(0, 0);
    energies[0+:ENERGY_W] = 19'd131_071;
    energies[47*ENERGY_W+:ENERGY_W] = 19'd131_072;
    energies[20*ENERGY_W+:ENERGY_W] = 19'd262_144;
    energies[21*ENERGY_W+:ENERGY_W] = 19'd7;
    energies[22*ENERGY_W+:ENERGY_W] = 19'd8;
    add(energies, 8, "code boundaries");
  endtask

  task automatic add_random(input int count);
    for (int n = 0; n < count; n++) begin
      int style = $urandom_range(1, 7);
      int bc_n;
      case ($urandom_range(
          0, 3
      ))
        0: bc_n = 1;
        1: bc_n = 8;
        2: bc_n = 16;
        default: bc_n = $urandom_range(1, 16);
      endcase
      add(fill(style, $urandom_range(0, MAX_ENERGY)), bc_n, "random");
    end
  endtask

  // Token line, as the time base shifts it
  always @(posedge clk) begin
    if (!rst_n) line_reg <= '0;
    else line_reg <= {line_reg[LINE-1:0], start};
  end

  // Codes from position 4 and energies from position 19, each for 13 cycles, noise otherwise
  always @(posedge clk) begin
    if (line_reg[POS_CELLS-1]) begin
      crossing_t c;
      c = pending.pop_front();
      cell_code <= c.codes;
      coded.push_back(c);
    end else if (!(|line_reg[POS_CELLS+SLOT-2:POS_CELLS-1])) begin
      for (int i = 0; i < CELLS; i++) cell_code[i*CODE_W+:CODE_W] <= 7'($urandom);
    end
  end

  always @(posedge clk) begin
    if (line_reg[POS_IN-1]) begin
      crossing_t c;
      result_t   r;
      c = coded.pop_front();
      energy <= c.energies;
      r.pairs  = reference_pairs(c.energies);
      r.fields = reference_fields(c.energies);
      r.codes  = c.codes;
      r.name   = c.name;
      expected_results.push_back(r);
      expected_frames.push_back(reference_frame(c, r));
      packing.push_back(c);
      n_count[c.bc_n]++;
      mode_count[c.mode]++;
    end else if (!(|line_reg[POS_IN+SLOT-2:POS_IN-1])) begin
      for (int i = 0; i < CELLS; i++) energy[i*ENERGY_W+:ENERGY_W] <= 19'($urandom);
    end
  end

  // The pack group's mode and N, loaded for use from position 58
  always @(posedge clk) begin
    if (line_reg[PACK_POS-1]) begin
      crossing_t c;
      c = packing.pop_front();
      cfg_mode <= c.mode;
      cfg_bc_n <= c.bc_n;
    end
  end

  initial begin
    n_count = '{default: 0};
    mode_count = '{default: 0};
  end

  // Pairs at position 58, frames at 64
  always @(negedge clk) begin
    if (rst_n) begin
      if (frame_training !== 1'b0 || upset !== 1'b0) begin
        errors++;
        $error("training flag %b or upset %b raised", frame_training, upset);
      end
      if (line_reg[POS_OUT]) begin
        result_t want;
        want = expected_results.pop_front();
        if (bc_payload !== want.pairs) begin
          errors++;
          for (int r = 0; r < PAIRS; r++) begin
            if (bc_payload[r*PAIR_W+:PAIR_W] !== want.pairs[r*PAIR_W+:PAIR_W]) begin
              $error("crossing %0d (%s) pair %0d: address %0d code %02h, expected %0d %02h",
                     pairs_checked, want.name, r, bc_payload[r*PAIR_W+:6],
                     bc_payload[r*PAIR_W+6+:ECODE_W], want.pairs[r*PAIR_W+:6],
                     want.pairs[r*PAIR_W+6+:ECODE_W]);
            end
          end
        end
        if (stc_payload !== want.fields) begin
          errors++;
          for (int k = 0; k < GROUPS; k++) begin
            if (stc_payload[k*FIELD_W+:FIELD_W] !== want.fields[k*FIELD_W+:FIELD_W]) begin
              $error("crossing %0d (%s) group %0d: field %03h, expected %03h", pairs_checked,
                     want.name, k, stc_payload[k*FIELD_W+:FIELD_W],
                     want.fields[k*FIELD_W+:FIELD_W]);
            end
          end
        end
        if (raw_payload !== want.codes) begin
          errors++;
          $error("crossing %0d (%s): repeater codes differ", pairs_checked, want.name);
        end
        pairs_checked++;
      end
      if (m_link_strobe) begin
        frame_t want;
        want = expected_frames.pop_front();
        if (m_link_data !== want) begin
          errors++;
          for (int link = 0; link < MAX_LINKS; link++) begin
            if (m_link_data[link*LINK_W+:LINK_W] !== want[link*LINK_W+:LINK_W]) begin
              $error("frame %0d link %0d: got %08h, expected %08h", frames_checked, link,
                     m_link_data[link*LINK_W+:LINK_W], want[link*LINK_W+:LINK_W]);
            end
          end
        end
        frames_checked++;
      end
    end
  end

  task automatic send_tokens(input int count);
    int gap;
    for (int n = 0; n < count; n++) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      gap = ($urandom_range(0, 3) == 0) ? $urandom_range(SLOT + 1, MAX_GAP) : SLOT;
      repeat (gap - 1) @(posedge clk);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    check_reference();
    add_directed();
    add_random(RANDOM_TOKENS);
    tokens_total = pending.size();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    send_tokens(tokens_total);
    repeat (LINE + 2) @(posedge clk);

    if (pairs_checked != tokens_total || frames_checked != tokens_total) begin
      $fatal(1, "checked %0d payload sets and %0d frames of %0d crossings", pairs_checked,
             frames_checked, tokens_total);
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatching crossings", errors);
    end
    $display("%0d crossings: N = 1 in %0d, N = 8 in %0d, N = 16 in %0d", tokens_total, n_count[1],
             n_count[8], n_count[16]);
    $display("frames in best-choice %0d, super-trigger-cell %0d, repeater %0d",
             mode_count[`MT_MODE_BEST_CHOICE], mode_count[`MT_MODE_STC],
             mode_count[`MT_MODE_REPEATER]);
    $display("PASS tb_mt_best_choice");
    $finish;
  end

endmodule
