// Unit testbench of the threshold-sum selector against records built here from the specification
`include "mt_defs.vh"

module tb_mt_threshold_sel;

  parameter int SEED = 1;
  parameter int TOKENS = 3000;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int CELLS = `MT_CELLS;
  localparam int ENERGY_W = `MT_ENERGY_W;
  localparam int THRESH_W = `MT_THRESH_W;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int EMPTY_W = `MT_REC_EMPTY_W;
  localparam int RECORD_W = EMPTY_W + CELLS * ECODE_W;
  localparam int LENGTH_W = `MT_START_W;
  localparam int ENERGY_MAX = 491_280;
  localparam int ENERGY_POS = `MT_TP_ENERGY;
  localparam int CNUM_POS = `MT_TP_BUFFER;
  // The whole record, header included, from this position on
  localparam int RECORD_POS = `MT_TP_RECORD_HEADER;

  typedef logic [RECORD_W-1:0] record_t;

  typedef struct {
    logic [CELLS*ENERGY_W-1:0] energy;
    logic [CELLS*THRESH_W-1:0] threshold;
    logic [CNUM_W-1:0]         cnum;
    bit                        link_err;
    bit                        strobe_err;
  } token_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic    [               L:0] tok_valid = '0;
  int                           tok_id               [L+1];
  logic    [CELLS*ENERGY_W-1:0] energy = '0;
  logic    [CELLS*THRESH_W-1:0] cfg_threshold = '1;
  logic    [        CNUM_W-1:0] crossing_number = '0;
  logic                         pack_link_err;
  logic                         pack_strobe_err;
  record_t                      record;
  logic    [      LENGTH_W-1:0] record_length;
  logic    [       COUNT_W-1:0] record_cells;

  token_t                       tokens               [int];
  int                           next_id = 0;
  int                           errors = 0;
  int                           checked = 0;
  int                           seen_none = 0;
  int                           seen_all = 0;
  int                           seen_saturated = 0;

  // Single upsets, each flipping one bit of a selector register once, for one token
  //
  // The first three are the prefix count of cell 7 (partial_reg bit 43) on an empty crossing, where
  // it makes 48 minus the unselected cells underflow, and bit 3 of the count in the prefix stage and
  // in the record register on a full crossing. The others each set one clear bit on a crossing of
  // about half the cells: the map before the prefix count, in the slide and after it, the count
  // chain's copies of the selection and of the count, the record's count and the length. The last
  // flips the count chain's cell count of the automatic mode choice, which leaves the record whole
  // and only changes the choice.
  localparam int UPSETS = 11;
  localparam int FLAGGED_UPSETS = UPSETS - 1;
  localparam int COUNT_LSB = CNUM_W;
  localparam int UPSET_FULL_SHAPE = 0;
  localparam int UPSET_EMPTY_SHAPE = 2;
  localparam int UPSET_HALF_SHAPE = 3;
  localparam int POS_SLIDE_DONE = `MT_TP_SELECT + 2 * SLOT + 3;

  typedef enum int {
    UPSET_PARTIAL,
    UPSET_COUNT,
    UPSET_RECORD_COUNT,
    UPSET_MAP,
    UPSET_COUNT_MAP,
    UPSET_HALF_MAP,
    UPSET_PACKED_COUNT,
    UPSET_PACKED_MAP,
    UPSET_RECORD_RAISED,
    UPSET_LENGTH,
    UPSET_CELLS
  } upset_e;

  localparam int UPSET_TOKEN[UPSETS] = '{
      TOKENS / 4,
      TOKENS / 2,
      3 * TOKENS / 4,
      TOKENS / 4 + 10,
      TOKENS / 4 + 20,
      TOKENS / 4 + 30,
      TOKENS / 2 + 10,
      TOKENS / 2 + 20,
      TOKENS / 2 + 30,
      3 * TOKENS / 4 + 10,
      3 * TOKENS / 4 + 20
  };
  localparam int UPSET_SHAPE[UPSETS] = '{
      UPSET_EMPTY_SHAPE,
      UPSET_FULL_SHAPE,
      UPSET_FULL_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE,
      UPSET_HALF_SHAPE
  };
  localparam int UPSET_POS[UPSETS] = '{
      `MT_TP_SELECT + 21,
      `MT_TP_SELECT + 27,
      RECORD_POS,
      `MT_TP_SELECT + 5,
      `MT_TP_SELECT + 5,
      POS_SLIDE_DONE - 1,
      POS_SLIDE_DONE + 2,
      POS_SLIDE_DONE + 2,
      RECORD_POS,
      RECORD_POS,
      RECORD_POS
  };
  int upsets_made = 0;
  int spoiled_checked = 0;

  mt_threshold_sel dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tok_valid      (tok_valid),
      .energy         (energy),
      .cfg_threshold  (cfg_threshold),
      .crossing_number(crossing_number),
      .pack_link_err  (pack_link_err),
      .pack_strobe_err(pack_strobe_err),
      .record         (record),
      .record_length  (record_length),
      .record_cells   (record_cells)
  );

  always #5 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("tb_mt_threshold_sel: %s (t=%0t)", message, $time);
  endtask

  // Energy code of the specification
  function automatic logic [ECODE_W-1:0] code_of(input int value);
    int lead;
    int exponent;
    int mantissa;
    if (value < 8) begin
      return ECODE_W'(value);
    end
    lead = 0;
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (value >= (1 << bit_index)) begin
        lead = bit_index;
      end
    end
    exponent = lead - 2;
    mantissa = value / (1 << (lead - 3)) - 8;
    if (exponent > 15) begin
      return 7'h7F;
    end
    return ECODE_W'(exponent * 8 + mantissa);
  endfunction

  function automatic record_t expected_record(input token_t token, output int length);
    record_t bits;
    int      count;
    int      energy_value;
    int      threshold_value;
    bits  = '0;
    count = 0;
    for (int address = 0; address < CELLS; address++) begin
      energy_value    = int'(token.energy[address*ENERGY_W+:ENERGY_W]);
      threshold_value = int'(token.threshold[address*THRESH_W+:THRESH_W]);
      if (energy_value >= threshold_value) begin
        bits[EMPTY_W-CELLS+address]          = 1'b1;
        bits[EMPTY_W+count*ECODE_W+:ECODE_W] = code_of(energy_value);
        count++;
      end
    end
    bits[CNUM_W-1:0]       = token.cnum;
    bits[CNUM_W+:COUNT_W]  = COUNT_W'(count);
    bits[CNUM_W+COUNT_W+1] = token.link_err;
    bits[CNUM_W+COUNT_W+2] = token.strobe_err;
    length                 = EMPTY_W + ECODE_W * count;
    return bits;
  endfunction

  // Stimulus of one crossing, with a few fixed shapes among the random ones
  function automatic token_t draw_token(input int id);
    token_t token;
    int     shape;
    int     value;
    token.cnum       = CNUM_W'(id % `MT_CROSSINGS);
    token.link_err   = ($urandom_range(0, 3) == 0);
    token.strobe_err = ($urandom_range(0, 3) == 0);
    shape            = $urandom_range(0, 9);
    for (int upset = 0; upset < UPSETS; upset++) begin
      if (id == UPSET_TOKEN[upset]) shape = UPSET_SHAPE[upset];
    end
    for (int address = 0; address < CELLS; address++) begin
      case (shape)
        0: begin
          value                                       = ENERGY_MAX;
          token.threshold[address*THRESH_W+:THRESH_W] = THRESH_W'($urandom());
        end
        1: begin
          value                                       = 0;
          token.threshold[address*THRESH_W+:THRESH_W] = '0;
        end
        2: begin
          value                                       = $urandom_range(0, 4094);
          token.threshold[address*THRESH_W+:THRESH_W] = '1;
        end
        3: begin
          value                                       = $urandom_range(0, 4095);
          token.threshold[address*THRESH_W+:THRESH_W] = THRESH_W'(value + $urandom_range(0, 1));
        end
        default: begin
          value = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 8191) :
              $urandom_range(0, ENERGY_MAX) >> $urandom_range(0, 18);
          token.threshold[address*THRESH_W+:THRESH_W] = THRESH_W'($urandom());
        end
      endcase
      token.energy[address*ENERGY_W+:ENERGY_W] = ENERGY_W'(value);
    end
    return token;
  endfunction

  // Token line with an occasional long gap
  int gap_left = 2;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_valid <= '0;
    end else begin
      tok_valid <= {tok_valid[L-1:0], gap_left == 0};
      for (int position = L; position > 0; position--) begin
        tok_id[position] <= tok_id[position-1];
      end
      if (gap_left == 0) begin
        tokens[next_id] = draw_token(next_id);
        tok_id[0] <= next_id;
        next_id   <= next_id + 1;
        gap_left  <= ($urandom_range(0, 19) == 0) ? $urandom_range(SLOT, 2 * SLOT) : SLOT - 1;
      end else begin
        gap_left <= gap_left - 1;
      end
    end
  end

  // Energies and thresholds change as the crossing's token reaches position 19, the crossing
  // number at 58; the error flags are seen with the token at 58
  always @(posedge clk) begin
    if (tok_valid[ENERGY_POS-1]) begin
      energy        <= tokens[tok_id[ENERGY_POS-1]].energy;
      cfg_threshold <= tokens[tok_id[ENERGY_POS-1]].threshold;
    end
    if (tok_valid[CNUM_POS-1]) begin
      crossing_number <= tokens[tok_id[CNUM_POS-1]].cnum;
    end
  end

  always @(*) begin
    pack_link_err   = 1'b0;
    pack_strobe_err = 1'b0;
    if (tok_valid[CNUM_POS]) begin
      pack_link_err   = tokens[tok_id[CNUM_POS]].link_err;
      pack_strobe_err = tokens[tok_id[CNUM_POS]].strobe_err;
    end
  end

  // Scrambled inputs between the valid windows must not matter
  always @(negedge clk) begin
    if (rst_n && !(|tok_valid[ENERGY_POS+SLOT-1:ENERGY_POS]) && $urandom_range(0, 1)) begin
      energy <= {CELLS{ENERGY_W'($urandom())}};
    end
  end

  // Upset injection: the register holds the flipped value from just after a falling edge, so
  // exactly one rising edge sees it. The record checks of the bound checker are off for the spoiled
  // record, whose count need not match its map or its length.
  logic    [CELLS*COUNT_W-1:0] held_partial;
  logic    [      COUNT_W-1:0] held_count;
  logic    [        CELLS-1:0] held_map;
  logic    [     LENGTH_W-1:0] held_length;
  record_t                     held_record;

  // Lowest clear bit, or highest when asked
  function automatic int clear_bit(input logic [CELLS-1:0] value, input int width, input bit high);
    int found;
    found = -1;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (!value[bit_index] && (found < 0 || high)) found = bit_index;
    end
    return found < 0 ? 0 : found;
  endfunction

  task automatic checks_off();
    $assertoff(0, dut.u_mt_threshold_sel_checker.a_count_is_map);
    $assertoff(0, dut.u_mt_threshold_sel_checker.a_length);
    $assertoff(0, dut.u_mt_threshold_sel_checker.a_zero_above_length);
    $assertoff(0, dut.u_mt_threshold_sel_checker.a_chains_agree);
    // Killed rather than turned off, because its attempt from the header position is still open
    // when a flip of the cell count lands
    $assertkill(0, dut.u_mt_threshold_sel_checker.a_cells_from_count_chain);
    $assertoff(0, dut.u_mt_threshold_sel_checker.a_cells_match_length);
  endtask

  task automatic checks_on();
    $asserton(0, dut.u_mt_threshold_sel_checker.a_count_is_map);
    $asserton(0, dut.u_mt_threshold_sel_checker.a_length);
    $asserton(0, dut.u_mt_threshold_sel_checker.a_zero_above_length);
    $asserton(0, dut.u_mt_threshold_sel_checker.a_chains_agree);
    $asserton(0, dut.u_mt_threshold_sel_checker.a_cells_from_count_chain);
    $asserton(0, dut.u_mt_threshold_sel_checker.a_cells_match_length);
  endtask

  task automatic flip(input upset_e upset);
    int bit_index;
    #1;
    checks_off();
    case (upset)
      UPSET_PARTIAL: begin
        held_partial     = dut.partial_reg;
        held_partial[43] = ~held_partial[43];
        force dut.partial_reg = held_partial;
      end
      UPSET_COUNT: begin
        held_count    = dut.count_reg;
        held_count[3] = ~held_count[3];
        force dut.count_reg = held_count;
      end
      UPSET_RECORD_COUNT: begin
        held_record              = dut.record_reg;
        held_record[COUNT_LSB+3] = ~held_record[COUNT_LSB+3];
        force dut.record_reg = held_record;
      end
      UPSET_MAP: begin
        held_map            = dut.map_reg;
        bit_index           = clear_bit(held_map, CELLS, 1'b0);
        held_map[bit_index] = 1'b1;
        force dut.map_reg = held_map;
      end
      UPSET_COUNT_MAP: begin
        held_map            = dut.count_map_reg;
        bit_index           = clear_bit(held_map, CELLS, 1'b0);
        held_map[bit_index] = 1'b1;
        force dut.count_map_reg = held_map;
      end
      UPSET_HALF_MAP: begin
        held_map            = dut.half_map_reg;
        bit_index           = clear_bit(held_map, CELLS, 1'b1);
        held_map[bit_index] = 1'b1;
        force dut.half_map_reg = held_map;
      end
      UPSET_PACKED_COUNT: begin
        held_count            = dut.packed_count_reg;
        bit_index             = clear_bit(CELLS'(held_count), COUNT_W, 1'b0);
        held_count[bit_index] = 1'b1;
        force dut.packed_count_reg = held_count;
      end
      UPSET_PACKED_MAP: begin
        held_map            = dut.packed_map_reg;
        bit_index           = clear_bit(held_map, CELLS, 1'b1);
        held_map[bit_index] = 1'b1;
        force dut.packed_map_reg = held_map;
      end
      UPSET_RECORD_RAISED: begin
        held_record = dut.record_reg;
        bit_index = clear_bit(CELLS'(held_record[COUNT_LSB+:COUNT_W]), COUNT_W, 1'b1);
        held_record[COUNT_LSB+bit_index] = 1'b1;
        force dut.record_reg = held_record;
      end
      UPSET_LENGTH: begin
        held_length            = dut.length_reg;
        bit_index              = clear_bit(CELLS'(held_length), LENGTH_W, 1'b1);
        held_length[bit_index] = 1'b1;
        force dut.length_reg = held_length;
      end
      default: begin
        held_count            = dut.cells_reg;
        bit_index             = clear_bit(CELLS'(held_count), COUNT_W, 1'b0);
        held_count[bit_index] = 1'b1;
        force dut.cells_reg = held_count;
      end
    endcase
    #1;
    case (upset)
      UPSET_PARTIAL: release dut.partial_reg;
      UPSET_COUNT: release dut.count_reg;
      UPSET_RECORD_COUNT, UPSET_RECORD_RAISED: release dut.record_reg;
      UPSET_MAP: release dut.map_reg;
      UPSET_COUNT_MAP: release dut.count_map_reg;
      UPSET_HALF_MAP: release dut.half_map_reg;
      UPSET_PACKED_COUNT: release dut.packed_count_reg;
      UPSET_PACKED_MAP: release dut.packed_map_reg;
      UPSET_LENGTH: release dut.length_reg;
      default: release dut.cells_reg;
    endcase
    upsets_made++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      for (int upset = 0; upset < UPSETS; upset++) begin
        if (tok_valid[UPSET_POS[upset]] && tok_id[UPSET_POS[upset]] == UPSET_TOKEN[upset]) begin
          flip(upset_e'(upset));
        end
      end
      if (tok_valid[RECORD_POS+1] && is_spoiled(tok_id[RECORD_POS+1])) begin
        checks_on();
      end
    end
  end

  // The specification lets an upset spoil the records of its own and the next crossing, but never
  // lengthen them, and a record whose count and map disagree must be cut to the smaller and
  // flagged. The selector hands the count of its map in the record and the count chain's count as
  // the length, and the buffer cuts and flags a record whose two disagree. Every upset here
  // changes one copy of the count or the map, so its own record must leave with the two apart,
  // and a record that leaves with them agreeing must be the crossing's own, whole.
  function automatic bit is_spoiled(input int id);
    for (int upset = 0; upset < UPSETS; upset++) begin
      if (id == UPSET_TOKEN[upset] || id == UPSET_TOKEN[upset] + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_upset_token(input int id);
    for (int upset = 0; upset < UPSETS; upset++) begin
      if (id == UPSET_TOKEN[upset]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_upset(input int id, input upset_e upset);
    return id == UPSET_TOKEN[upset];
  endfunction

  int flagged_checked = 0;

  task automatic check_spoiled(input int id);
    record_t expected;
    int      length;
    int      cells;
    int      count;
    int      taken;
    bit      apart;
    expected = expected_record(tokens[id], length);
    cells    = int'(expected[CNUM_W+:COUNT_W]);
    count    = int'(record[CNUM_W+:COUNT_W]);
    taken    = count;
    if (int'(record_length) < EMPTY_W) begin
      taken = 0;
    end else if ((int'(record_length) - EMPTY_W) / ECODE_W < taken) begin
      taken = (int'(record_length) - EMPTY_W) / ECODE_W;
    end
    if (taken > CELLS) taken = CELLS;
    apart = int'(record_length) != EMPTY_W + ECODE_W * count;
    spoiled_checked++;
    if (taken > cells) begin
      fail($sformatf(
           "token %0d after an upset: %0d cells taken (count %0d, %0d bits), %0d selected",
           id,
           taken,
           count,
           record_length,
           cells
           ));
    end
    if (record[CNUM_W-1:0] !== expected[CNUM_W-1:0]) begin
      fail($sformatf("token %0d after an upset: crossing number %0d", id, record[CNUM_W-1:0]));
    end
    if (apart) begin
      flagged_checked++;
    end else if (record !== expected || int'(record_length) != length) begin
      fail($sformatf(
           "token %0d after an upset: count %0d and length %0d agree, record %h, expected %h",
           id,
           count,
           record_length,
           record,
           expected
           ));
    end
    // The length and the choice's cell count come from one count chain, so only a flip in one of
    // their own registers sets them apart
    if (!is_upset(
            id, UPSET_LENGTH
        ) && !is_upset(
            id, UPSET_CELLS
        ) && int'(record_length) != EMPTY_W + ECODE_W * int'(record_cells)) begin
      fail($sformatf(
           "token %0d after an upset: length %0d and cell count %0d apart",
           id,
           record_length,
           record_cells
           ));
    end
    if (is_upset(id, UPSET_CELLS)) begin
      if (apart || int'(record_cells) == cells) begin
        fail($sformatf(
             "token %0d: the cell count flip gave count %0d, length %0d, cells %0d",
             id,
             count,
             record_length,
             record_cells
             ));
      end
    end else if (is_upset_token(id) && !apart) begin
      fail($sformatf(
           "token %0d: the upset left count %0d and length %0d in agreement",
           id,
           count,
           record_length
           ));
    end
  endtask

  always @(posedge clk) begin
    record_t expected;
    int      length;
    int      count;
    if (rst_n && tok_valid[RECORD_POS] && is_spoiled(tok_id[RECORD_POS])) begin
      check_spoiled(tok_id[RECORD_POS]);
      tokens.delete(tok_id[RECORD_POS] - 1);
    end else if (rst_n && tok_valid[RECORD_POS]) begin
      expected = expected_record(tokens[tok_id[RECORD_POS]], length);
      count    = int'(expected[CNUM_W+:COUNT_W]);
      checked++;
      if (count == 0) seen_none++;
      if (count == CELLS) seen_all++;
      if (expected[EMPTY_W+:ECODE_W] == 7'h7F && count > 0) seen_saturated++;
      if (record !== expected) begin
        fail($sformatf("token %0d: record %h, expected %h", tok_id[RECORD_POS], record, expected));
      end
      if (record_length !== LENGTH_W'(length)) begin
        fail($sformatf(
             "token %0d: length %0d, expected %0d", tok_id[RECORD_POS], record_length, length));
      end
      if (record_cells !== COUNT_W'(count)) begin
        fail($sformatf(
             "token %0d: cell count %0d, expected %0d", tok_id[RECORD_POS], record_cells, count));
      end
      tokens.delete(tok_id[RECORD_POS] - 1);
    end
  end

  initial begin
    void'($urandom(SEED));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (next_id < TOKENS) begin
      @(posedge clk);
    end
    repeat (L + 2 * SLOT) @(posedge clk);
    $display("tb_mt_threshold_sel: %0d records checked, %0d empty, %0d full, %0d saturated",
             checked, seen_none, seen_all, seen_saturated);
    $display(
        "tb_mt_threshold_sel: %0d upsets, %0d spoiled records checked for form, %0d to be flagged",
        upsets_made, spoiled_checked, flagged_checked);
    if (checked < TOKENS - 10 - 2 * UPSETS) fail("too few records checked");
    if (upsets_made != UPSETS || spoiled_checked != 2 * UPSETS || flagged_checked < FLAGGED_UPSETS)
      fail("an upset was not made or not checked");
    if (seen_none == 0 || seen_all == 0 || seen_saturated == 0) fail("a record shape was not met");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_threshold_sel: %0d errors", errors);
    end
    $display("PASS tb_mt_threshold_sel");
    $finish;
  end

endmodule
