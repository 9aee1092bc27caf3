// Unit testbench of the payload buffer, with its own bit-queue model of the record stream and the
// whole records of the automatic modes
`include "mt_defs.vh"

module tb_mt_payload_buffer;

  parameter int MAX_LINKS = 13;
  parameter int BUF_DEPTH = 12;
  parameter int SEED = 1;
  parameter int TOKENS = 16000;
  parameter int MEASURED_TOKENS = 4000;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int CELLS = `MT_CELLS;
  localparam int ECODE_W = `MT_ECODE_W;
  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int EMPTY_W = `MT_REC_EMPTY_W;
  localparam int RECORD_W = EMPTY_W + CELLS * ECODE_W;
  localparam int LENGTH_W = `MT_START_W;
  localparam int POINTER_W = `MT_POINTER_W;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int P_MIN = EMPTY_W;
  localparam int FRAME_ROOM = MAX_LINKS * `MT_LINK_W - POINTER_W;
  localparam int P_MAX = FRAME_ROOM < 511 ? FRAME_ROOM : 511;
  localparam int BUF_W = `MT_BUF_PAYLOAD_W(MAX_LINKS);
  localparam int WHOLE_W = BUF_W < RECORD_W ? BUF_W : RECORD_W;
  // Largest P of a valid table in the automatic modes, which need the mode and flags fields
  localparam int AUTO_ROOM = MAX_LINKS * `MT_LINK_W - `MT_MODE_W - `MT_FLAGS_W;
  localparam int P_AUTO_MAX = AUTO_ROOM < 511 ? AUTO_ROOM : 511;
  localparam int AUTO_MAX_LIMIT = (P_AUTO_MAX - EMPTY_W) / ECODE_W < CELLS ?
      (P_AUTO_MAX - EMPTY_W) / ECODE_W : CELLS;
  localparam int DECIDE_POS = `MT_TP_BUFFER;
  localparam int RECORD_POS = `MT_TP_RECORD;
  localparam int HEADER_POS = `MT_TP_RECORD_HEADER;
  localparam int OUT_POS = `MT_TP_PAYLOAD;
  localparam logic [2:0] MODE_ENCODER = `MT_MODE_ENCODER;
  localparam logic [2:0] MODE_THRESHOLD = `MT_MODE_THRESHOLD;
  localparam logic [2:0] MODE_ENCODER_B = `MT_MODE_ENCODER_B;
  localparam logic [2:0] MODE_AUTO = `MT_MODE_AUTO;
  localparam logic [2:0] MODE_AUTO_B = `MT_MODE_AUTO_B;
  localparam logic [POINTER_W-1:0] POINTER_NONE = `MT_POINTER_NONE;

  // Record header fields
  localparam int TRUNC_BIT = CNUM_W + COUNT_W;
  localparam int LINK_BIT = TRUNC_BIT + 1;
  localparam int STROBE_BIT = TRUNC_BIT + 2;
  localparam int MAP_LSB = STROBE_BIT + 1;

  typedef logic [RECORD_W-1:0] record_t;

  // Selector register flipped in a record presented to the buffer: the record's count, the length,
  // the count chain before both the length and the cell count of the choice, that cell count, a
  // record bit above the length, or a map bit after the count was taken from the map. A map flip
  // sets the clear bit, or clears the set bit, whose rank from the lowest address is flip_bit.
  localparam int FLIP_NONE = 0;
  localparam int FLIP_COUNT = 1;
  localparam int FLIP_LENGTH = 2;
  localparam int FLIP_CHAIN = 3;
  localparam int FLIP_CELLS = 4;
  localparam int FLIP_ABOVE = 5;
  localparam int FLIP_MAP_SET = 6;
  localparam int FLIP_MAP_CLEAR = 7;

  // What happens to one token at the buffer
  typedef struct {
    int         cnum;
    bit         commit;
    logic [2:0] mode;
    int         cap;
    int         auto_max;
    bit         discard;
    bit         out_reset;
    bit         training;
    record_t    record;
    int         length;
    bit         directed;
    int         flip;
    int         flip_bit;
  } token_t;

  // One token of a directed case, and what its frame must show when check is set
  typedef struct {
    string      name;
    bit         out_reset;
    int         train_count;
    bit         commit;
    logic [2:0] mode;
    int         cap;
    int         auto_max;
    bit         new_table;
    int         cells;
    int         flip;
    int         flip_bit;
    bit         check;
    bit         trunc;
    bit         take_previous;
    bit         expect_record;
    bit         expect_cut;
  } step_t;

  typedef enum {
    COMMIT_NONE,
    COMMIT_ENTER,
    COMMIT_LEAVE,
    COMMIT_CHANGE
  } commit_kind_t;

  typedef struct {
    string                name;
    logic [BUF_W-1:0]     payload;
    logic [POINTER_W-1:0] pointer;
    bit                   trunc;
    bit                   auto;
    bit                   record;
    bit                   record_cut;
  } hand_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic    [          L:0] tok_valid = '0;
  int                      tok_id                      [L+1];
  logic    [          2:0] cfg_buf_mode = MODE_ENCODER;
  logic    [          8:0] cfg_buf_payload_cap = 9'd80;
  logic    [          5:0] cfg_buf_auto_max_cells = '0;
  logic                    buf_discard;
  logic                    pack_train;
  logic                    frame_training;
  record_t                 record = '0;
  logic    [ LENGTH_W-1:0] record_length = '0;
  logic    [  COUNT_W-1:0] record_cells = '0;
  logic    [    BUF_W-1:0] buf_payload;
  logic    [POINTER_W-1:0] buf_pointer;
  logic                    buf_trunc;
  logic                    buf_record;
  logic                    buf_record_cut;
  logic                    upset;

  token_t                  tokens                      [int];
  int                      next_id = 0;
  int                      errors = 0;
  int                      frames_checked = 0;
  bit                      upset_expected = 1'b0;
  bit                      row_flip_expected = 1'b0;
  int                      row_flip_frames = 0;
  int                      row_flip_frames_spoiled = 0;

  mt_payload_buffer #(
      .MAX_LINKS(MAX_LINKS),
      .BUF_DEPTH(BUF_DEPTH)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tok_valid             (tok_valid),
      .cfg_buf_mode          (cfg_buf_mode),
      .cfg_buf_payload_cap   (cfg_buf_payload_cap),
      .cfg_buf_auto_max_cells(cfg_buf_auto_max_cells),
      .buf_discard           (buf_discard),
      .pack_train            (pack_train),
      .frame_training        (frame_training),
      .record                (record),
      .record_length         (record_length),
      .record_cells          (record_cells),
      .buf_payload           (buf_payload),
      .buf_pointer           (buf_pointer),
      .buf_trunc             (buf_trunc),
      .buf_record            (buf_record),
      .buf_record_cut        (buf_record_cut),
      .upset                 (upset)
  );

  always #5 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("tb_mt_payload_buffer: %s (t=%0t)", message, $time);
  endtask

  // Inputs seen at their token positions
  logic [L:0] line_discard = '0;
  logic [L:0] line_out_reset = '0;
  logic [L:0] line_training = '0;

  assign buf_discard    = tok_valid[DECIDE_POS-1] && line_discard[DECIDE_POS-1];
  assign pack_train     = tok_valid[DECIDE_POS] && line_out_reset[DECIDE_POS];
  assign frame_training = tok_valid[DECIDE_POS] && line_training[DECIDE_POS];

  // Stimulus state: the settings the next commit starts from, load and training run
  logic   [2:0] plan_mode = MODE_ENCODER;
  int           plan_cap = 80;
  int           plan_auto_max = 0;
  int           cnum_next = 0;
  int           train_left = 0;
  real          load = 0.5;
  bit           uniform_lengths = 1'b0;
  bit           commit_wanted = 1'b0;
  logic   [2:0] commit_mode;
  int           commit_cap;
  int           commit_auto_max;
  bit           commit_table;

  // Counters of the cases met
  int           seen_cut = 0;
  bit           measuring = 1'b0;
  int           measured_crossings = 0;
  int           measured_cut = 0;
  longint       measured_bits = 0;
  int           seen_exact_fit = 0;
  int           seen_full = 0;
  int           seen_empty = 0;
  int           seen_short = 0;
  int           seen_tail_catch = 0;
  int           seen_row_straddle = 0;
  int           seen_frame_straddle = 0;
  int           seen_leave = 0;
  int           seen_change_cap = 0;
  int           seen_change_table = 0;
  int           seen_enter = 0;
  int           seen_reset_zero = 0;
  int           seen_training = 0;
  int           seen_cap_min = 0;
  int           seen_cap_max = 0;
  int           seen_pointer = 0;
  int           seen_many_starts = 0;
  int           records_appended = 0;
  int           records_delivered = 0;
  int           seen_flip_raise           [3] = '{0, 0, 0};
  int           seen_flip_lower           [3] = '{0, 0, 0};
  int           seen_flip_over = 0;
  int           seen_flip_room = 0;
  int           seen_flip_flagged = 0;
  int           seen_auto_record = 0;
  int           seen_auto_latents = 0;
  int           seen_auto_limit = 0;
  int           seen_auto_above = 0;
  int           seen_auto_disagree = 0;
  int           seen_auto_long = 0;
  int           seen_auto_choice_flip = 0;
  int           seen_auto_above_flip = 0;
  int           seen_auto_map_set = 0;
  int           seen_queued_map_set = 0;
  int           seen_queued_map_clear = 0;
  int           seen_queued_map_full = 0;
  int           seen_queued_map_cut = 0;
  int           seen_auto_map_clear = 0;
  int           seen_auto_b = 0;

  function automatic int poisson(input real mean);
    real limit;
    real product;
    int  count;
    limit   = $exp(-mean);
    product = 1.0;
    count   = -1;
    do begin
      count++;
      product = product * ($urandom() / 4294967296.0);
    end while (product > limit && count < CELLS);
    return count;
  endfunction

  // A record of the specification's layout with count cells at random addresses
  function automatic record_t make_record(input int cnum, input int count);
    record_t             bits;
    logic    [CELLS-1:0] map;
    int                  placed;
    int                  address;
    bits   = '0;
    map    = '0;
    placed = 0;
    while (placed < count) begin
      address = $urandom_range(0, CELLS - 1);
      if (!map[address]) begin
        map[address] = 1'b1;
        placed++;
      end
    end
    bits[CNUM_W-1:0]         = CNUM_W'(cnum);
    bits[TRUNC_BIT-1:CNUM_W] = COUNT_W'(count);
    bits[LINK_BIT]           = ($urandom_range(0, 9) == 0);
    bits[STROBE_BIT]         = ($urandom_range(0, 9) == 0);
    bits[MAP_LSB+:CELLS]     = map;
    for (int slot = 0; slot < count; slot++) begin
      bits[EMPTY_W+slot*ECODE_W+:ECODE_W] = ECODE_W'($urandom());
    end
    return bits;
  endfunction

  // Cells of a crossing in the automatic modes: mostly around AUTO_MAX_CELLS, now and then any
  function automatic int cells_for_auto();
    int top;
    if ($urandom_range(0, 4) == 0) begin
      return $urandom_range(0, CELLS);
    end
    top = plan_auto_max + 2 < CELLS ? plan_auto_max + 2 : CELLS;
    return $urandom_range(plan_auto_max > 2 ? plan_auto_max - 2 : 0, top);
  endfunction

  function automatic bit is_auto(input logic [2:0] mode);
    return mode == MODE_AUTO || mode == MODE_AUTO_B;
  endfunction

  function automatic int cells_for_load();
    real mean;
    if (uniform_lengths) begin
      return $urandom_range(0, CELLS);
    end
    mean = (load * plan_cap - EMPTY_W) / ECODE_W;
    if (mean < 0.0) begin
      mean = 0.0;
    end
    return poisson(mean);
  endfunction

  // Directed steps still to draw, and the frames they check
  step_t   script            [$];
  hand_t   hand              [int];
  int      hand_planned = 0;
  int      hand_expected = 0;
  int      hand_checked = 0;
  record_t last_record = '0;
  int      last_length = 0;

  // One token's events, drawn when it starts
  function automatic token_t draw_token(input int id);
    token_t token;
    step_t  step;
    hand_t  check;
    int     count;
    int     take;
    bit     directed;
    directed = script.size() > 0;
    if (directed) begin
      step = script.pop_front();
      if (step.commit) begin
        commit_mode     = step.mode;
        commit_cap      = step.cap;
        commit_auto_max = step.auto_max;
        commit_table    = step.new_table;
        commit_wanted   = 1'b1;
      end
    end
    token.directed = directed;
    token.flip     = directed ? step.flip : FLIP_NONE;
    token.flip_bit = directed ? step.flip_bit : 0;
    token.cnum     = cnum_next;
    cnum_next      = (cnum_next + 1) % CROSSINGS;
    token.commit   = commit_wanted;
    token.discard  = 1'b0;
    if (commit_wanted) begin
      // Discard rules of the specification: leaving the mode, or staying with a new P or table
      if (plan_mode == MODE_THRESHOLD && commit_mode != MODE_THRESHOLD) begin
        token.discard = 1'b1;
        seen_leave++;
      end else if (plan_mode == MODE_THRESHOLD && commit_mode == MODE_THRESHOLD) begin
        if (commit_cap != plan_cap) begin
          token.discard = 1'b1;
          seen_change_cap++;
        end else if (commit_table) begin
          token.discard = 1'b1;
          seen_change_table++;
        end
      end else if (commit_mode == MODE_THRESHOLD) begin
        seen_enter++;
      end
      plan_mode     = commit_mode;
      plan_cap      = commit_cap;
      plan_auto_max = commit_auto_max;
      commit_wanted = 1'b0;
    end
    token.mode      = plan_mode;
    token.cap       = plan_cap;
    token.auto_max  = plan_auto_max;

    // Output link resets: a new one may restart a run in progress
    token.out_reset = directed ? step.out_reset : ($urandom_range(0, 149) == 0);
    if (token.out_reset) begin
      train_left = directed ? step.train_count : $urandom_range(0, 3);
      if (train_left == 0) begin
        seen_reset_zero++;
      end
    end
    token.training = train_left > 0;
    if (train_left > 0) begin
      train_left--;
    end

    count        = directed ? step.cells : is_auto(plan_mode) ? cells_for_auto() : cells_for_load();
    token.record = make_record(token.cnum, count);
    token.length = EMPTY_W + ECODE_W * count;

    // The frame of a directed check takes nothing, or the head of the record just before it. In
    // the automatic modes it holds its own record, or that record's header alone when the step
    // expects it cut.
    if (directed && step.check) begin
      check.name       = step.name;
      check.trunc      = step.trunc;
      check.payload    = '0;
      check.pointer    = POINTER_NONE;
      check.auto       = is_auto(plan_mode);
      check.record     = step.expect_record;
      check.record_cut = step.expect_cut;
      if (is_auto(plan_mode) && step.expect_cut) begin
        check.payload[CNUM_W-1:0] = token.record[CNUM_W-1:0];
        check.payload[TRUNC_BIT]  = 1'b1;
        check.payload[LINK_BIT]   = token.record[LINK_BIT];
        check.payload[STROBE_BIT] = token.record[STROBE_BIT];
      end else if (is_auto(plan_mode)) begin
        for (int index = 0; index < token.length; index++) begin
          check.payload[index] = token.record[index];
        end
      end
      if (step.take_previous) begin
        take = last_length < plan_cap ? last_length : plan_cap;
        for (int index = 0; index < take; index++) begin
          check.payload[index] = last_record[index];
        end
        check.pointer = '0;
      end
      hand[id] = check;
      hand_expected++;
    end
    last_record = token.record;
    last_length = token.length;
    return token;
  endfunction

  // Token line: one token a slot, sometimes a longer gap as after a relock
  int gap_left = 0;

  always @(posedge clk) begin
    token_t token;
    if (!rst_n) begin
      tok_valid <= '0;
      gap_left  <= 2;
    end else begin
      tok_valid      <= {tok_valid[L-1:0], gap_left == 0};
      line_discard   <= {line_discard[L-1:0], 1'b0};
      line_out_reset <= {line_out_reset[L-1:0], 1'b0};
      line_training  <= {line_training[L-1:0], 1'b0};
      for (int position = L; position > 0; position--) begin
        tok_id[position] <= tok_id[position-1];
      end
      if (gap_left == 0) begin
        token           = draw_token(next_id);
        tokens[next_id] = token;
        line_discard[0] <= token.discard;
        line_out_reset[0] <= token.out_reset;
        line_training[0] <= token.training;
        tok_id[0] <= next_id;
        next_id <= next_id + 1;
        gap_left <= ($urandom_range(0, 39) == 0) ? $urandom_range(SLOT, 2 * SLOT - 2) : SLOT - 1;
      end else begin
        gap_left <= gap_left - 1;
      end
    end
  end

  // Configuration and record, as the configuration unit and the selector present them
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_buf_mode           <= MODE_ENCODER;
      cfg_buf_payload_cap    <= 9'd80;
      cfg_buf_auto_max_cells <= '0;
    end else if (tok_valid[DECIDE_POS-1] && tokens[tok_id[DECIDE_POS-1]].commit) begin
      cfg_buf_mode           <= tokens[tok_id[DECIDE_POS-1]].mode;
      cfg_buf_payload_cap    <= 9'(tokens[tok_id[DECIDE_POS-1]].cap);
      cfg_buf_auto_max_cells <= 6'(tokens[tok_id[DECIDE_POS-1]].auto_max);
    end
  end

  // Reference model: the stream as a queue of bits, with a mark on each record's first bit
  bit stream              [$];
  bit first_bit           [$];
  int owner               [$];
  int stream_position = 0;
  bit flag_owed = 1'b0;

  typedef struct {
    logic [BUF_W-1:0]     payload;
    logic [BUF_W-1:0]     spoiled;
    logic [POINTER_W-1:0] pointer;
    bit                   trunc;
    bit                   data_frame;
    bit                   auto;
    bit                   record;
    bit                   record_cut;
  } expect_t;

  // Records that an upset was allowed to spoil, by token
  bit spoiled_record[int];

  expect_t expected[int];

  // Cut a record to the largest number of its cells, in ascending address order, that fits
  function automatic record_t cut_record(input record_t full, input int free, output int length,
                                         output bit cut);
    record_t bits;
    int      kept;
    length = EMPTY_W + ECODE_W * int'(full[TRUNC_BIT-1:CNUM_W]);
    cut    = length > free;
    if (!cut) begin
      return full;
    end
    kept            = (free - EMPTY_W) / ECODE_W;
    bits            = first_cells(full, kept);
    bits[TRUNC_BIT] = 1'b1;
    length          = EMPTY_W + ECODE_W * kept;
    return bits;
  endfunction

  // Upsets in the selector's count, length or map register, as the buffer sees them at its port
  //
  // One bit of the count field, the length or the map is flipped. The specification judges a
  // queued record by its map count, its count field and the cells its length gives. When they do
  // not all agree, the record is cut to the smallest of the three, keeps that many of its map bits
  // from the lowest address up and the codes of its first that many slots, and sets its own flag
  // and the frame's. A flip that raises one value therefore leaves the cells as they were but
  // flagged, and a flip that lowers one appends only the cells left, flagged.
  function automatic int flipped_count(input token_t token);
    int count;
    count = int'(token.record[TRUNC_BIT-1:CNUM_W]);
    return token.flip == FLIP_COUNT ? count ^ (1 << token.flip_bit) : count;
  endfunction

  // The count chain gives the length and the choice's cell count, so a flip there moves both
  function automatic int chain_count(input token_t token);
    int count;
    count = int'(token.record[TRUNC_BIT-1:CNUM_W]);
    return token.flip == FLIP_CHAIN ? count ^ (1 << token.flip_bit) : count;
  endfunction

  function automatic int flipped_length(input token_t token);
    if (token.flip == FLIP_CHAIN) begin
      return EMPTY_W + ECODE_W * chain_count(token);
    end
    return token.flip == FLIP_LENGTH ? token.length ^ (1 << token.flip_bit) : token.length;
  endfunction

  function automatic int flipped_cells(input token_t token);
    return token.flip == FLIP_CELLS ? chain_count(token) ^ (1 << token.flip_bit) :
        chain_count(token);
  endfunction

  function automatic int map_cells(input token_t token);
    return $countones(token.record[MAP_LSB+:CELLS]);
  endfunction

  // The map as the buffer sees it
  function automatic logic [CELLS-1:0] flipped_map(input token_t token);
    logic [CELLS-1:0] map;
    logic             target;
    int               rank;
    bit               done;
    map = token.record[MAP_LSB+:CELLS];
    if (token.flip == FLIP_MAP_SET || token.flip == FLIP_MAP_CLEAR) begin
      target = token.flip == FLIP_MAP_CLEAR;
      rank   = 0;
      done   = 1'b0;
      for (int address = 0; address < CELLS; address++) begin
        if (!done && map[address] == target) begin
          if (rank == token.flip_bit) begin
            map[address] = !target;
            done         = 1'b1;
          end
          rank++;
        end
      end
    end
    return map;
  endfunction

  function automatic bit count_disagrees(input token_t token);
    return flipped_count(token) != $countones(flipped_map(token)) ||
        flipped_length(token) != EMPTY_W + ECODE_W * flipped_count(token);
  endfunction

  // The record with its count field and map as the buffer receives them
  function automatic record_t received_record(input token_t token);
    record_t bits;
    bits                     = token.record;
    bits[TRUNC_BIT-1:CNUM_W] = COUNT_W'(flipped_count(token));
    bits[MAP_LSB+:CELLS]     = flipped_map(token);
    return bits;
  endfunction

  function automatic int cells_taken(input token_t token);
    int cells;
    int length;
    cells  = flipped_count(token);
    length = flipped_length(token);
    if ($countones(flipped_map(token)) < cells) begin
      cells = $countones(flipped_map(token));
    end
    if (length < EMPTY_W) begin
      cells = 0;
    end else if ((length - EMPTY_W) / ECODE_W < cells) begin
      cells = (length - EMPTY_W) / ECODE_W;
    end
    return cells < CELLS ? cells : CELLS;
  endfunction

  // The first cells of a record, its count set to match
  function automatic record_t first_cells(input record_t full, input int cells);
    record_t bits;
    int      seen;
    bits = full;
    seen = 0;
    for (int address = 0; address < CELLS; address++) begin
      if (full[MAP_LSB+address]) begin
        if (seen >= cells) begin
          bits[MAP_LSB+address] = 1'b0;
        end
        seen++;
      end
    end
    for (int slot = cells; slot < CELLS; slot++) begin
      bits[EMPTY_W+slot*ECODE_W+:ECODE_W] = '0;
    end
    bits[TRUNC_BIT-1:CNUM_W] = COUNT_W'(cells);
    return bits;
  endfunction

  // Flip one bit of the map, the count or the length, raising or lowering it as asked
  task automatic draw_flip(inout token_t token, input bit raise, input bit map, input int room,
                          input bit near_full);
    int value;
    int width;
    int candidates[$];
    int set_cells;
    if (map) begin
      set_cells  = map_cells(token);
      token.flip = raise ? FLIP_MAP_SET : FLIP_MAP_CLEAR;
      if (raise && set_cells < CELLS) begin
        token.flip_bit = $urandom_range(0, CELLS - set_cells - 1);
        seen_queued_map_set++;
      end else if (!raise && set_cells > 0) begin
        token.flip_bit = $urandom_range(0, set_cells - 1);
        seen_queued_map_clear++;
      end else begin
        token.flip = FLIP_NONE;
        return;
      end
      if (near_full) begin
        seen_queued_map_full++;
      end
      return;
    end
    token.flip = $urandom_range(FLIP_COUNT, FLIP_LENGTH);
    width      = token.flip == FLIP_COUNT ? COUNT_W : LENGTH_W;
    value      = token.flip == FLIP_COUNT ? int'(token.record[TRUNC_BIT-1:CNUM_W]) : token.length;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] != raise) begin
        candidates.push_back(bit_index);
      end
    end
    if (candidates.size() == 0) begin
      token.flip = FLIP_NONE;
      return;
    end
    token.flip_bit = candidates[$urandom_range(0, candidates.size()-1)];
    if (raise) begin
      seen_flip_raise[token.flip]++;
      if (flipped_count(token) > CELLS || flipped_length(token) > RECORD_W) begin
        seen_flip_over++;
      end
      if (token.length <= room && EMPTY_W + ECODE_W * flipped_count(
              token
          ) > room || token.length <= room && flipped_length(
              token
          ) > room) begin
        seen_flip_room++;
      end
    end else begin
      seen_flip_lower[token.flip]++;
    end
  endtask

  // An upset in the automatic modes: one bit of the record's count, the length, the count chain,
  // the choice's own cell count, the record above its length, which the mask must hide, or the map
  task automatic draw_auto_flip(inout token_t token);
    int set_cells;
    token.flip = $urandom_range(FLIP_COUNT, FLIP_MAP_CLEAR);
    set_cells  = map_cells(token);
    case (token.flip)
      FLIP_LENGTH: token.flip_bit = $urandom_range(0, LENGTH_W - 1);
      FLIP_ABOVE: begin
        if (token.length >= WHOLE_W) begin
          token.flip = FLIP_NONE;
        end else begin
          // Half of them on the first bit above the length, where a mask one bit long shows
          if ($urandom_range(0, 1) == 1) begin
            token.flip_bit = token.length;
          end else begin
            token.flip_bit = $urandom_range(token.length, WHOLE_W - 1);
          end
          seen_auto_above_flip++;
        end
      end
      FLIP_MAP_SET: begin
        if (set_cells == CELLS) begin
          token.flip = FLIP_NONE;
        end else begin
          token.flip_bit = $urandom_range(0, CELLS - set_cells - 1);
        end
      end
      FLIP_MAP_CLEAR: begin
        if (set_cells == 0) begin
          token.flip = FLIP_NONE;
        end else begin
          token.flip_bit = $urandom_range(0, set_cells - 1);
        end
      end
      default: token.flip_bit = $urandom_range(0, COUNT_W - 1);
    endcase
  endtask

  // Frame of a crossing in the automatic modes: the record is chosen by the count chain's cell
  // count, and it leaves as its header alone when its map count, count field and length do not
  // all agree or it is longer than P
  task automatic model_auto(input token_t token, inout expect_t frame);
    int count;
    int length;
    int map_count;
    bit long;
    bit disagree;
    count            = flipped_count(token);
    length           = flipped_length(token);
    map_count        = $countones(flipped_map(token));
    disagree         = length != EMPTY_W + ECODE_W * count || count != map_count;
    long             = length > token.cap;
    frame.auto       = 1'b1;
    frame.record     = flipped_cells(token) <= token.auto_max;
    frame.record_cut = disagree || long;
    if (frame.record_cut) begin
      frame.payload[CNUM_W-1:0] = token.record[CNUM_W-1:0];
      frame.payload[TRUNC_BIT]  = 1'b1;
      frame.payload[LINK_BIT]   = token.record[LINK_BIT];
      frame.payload[STROBE_BIT] = token.record[STROBE_BIT];
    end else begin
      for (int index = 0; index < length && index < BUF_W; index++) begin
        frame.payload[index] = token.record[index];
      end
    end
    if (frame.record) seen_auto_record++;
    else seen_auto_latents++;
    if (frame.record && flipped_cells(token) == token.auto_max) seen_auto_limit++;
    if (!frame.record && flipped_cells(token) == token.auto_max + 1) seen_auto_above++;
    if (frame.record && disagree) seen_auto_disagree++;
    if (frame.record && long && !disagree) seen_auto_long++;
    if (token.flip == FLIP_CELLS) seen_auto_choice_flip++;
    if (token.flip == FLIP_MAP_SET) seen_auto_map_set++;
    if (token.flip == FLIP_MAP_CLEAR) seen_auto_map_clear++;
    if (token.mode == MODE_AUTO_B) seen_auto_b++;
  endtask

  task automatic model_token(input int id);
    token_t  token;
    expect_t frame;
    bit      threshold;
    int      take;
    int      free;
    int      length;
    int      starts;
    bit      cut;
    bit      first_record_bit;
    bit      near_full;
    record_t bits;
    token            = tokens[id];
    threshold        = token.mode == MODE_THRESHOLD;
    frame.payload    = '0;
    frame.spoiled    = '0;
    frame.pointer    = POINTER_NONE;
    frame.trunc      = 1'b0;
    frame.data_frame = !token.training;
    frame.auto       = 1'b0;
    frame.record     = 1'b0;
    frame.record_cut = 1'b0;

    // Events that empty the queue before this frame owe the flag only if they drop a record
    if ((token.discard || token.out_reset) && stream.size() > 0) begin
      flag_owed = 1'b1;
    end
    if (token.discard || token.out_reset || token.training) begin
      stream.delete();
      first_bit.delete();
      owner.delete();
    end

    if (token.training) begin
      if (threshold) begin
        flag_owed = 1'b1;
      end
      seen_training++;
    end else begin
      frame.trunc = flag_owed;
      flag_owed   = 1'b0;
      if (threshold && stream.size() < token.cap && stream.size() > 0) begin
        seen_short++;
      end
      if (threshold && stream.size() == 0) begin
        seen_empty++;
      end
      take = (stream.size() < token.cap) ? stream.size() : token.cap;
      if (!threshold) begin
        take = 0;
      end
      starts = 0;
      for (int index = 0; index < take; index++) begin
        frame.payload[index] = stream.pop_front();
        first_record_bit     = first_bit.pop_front();
        frame.spoiled[index] = spoiled_record.exists(owner.pop_front());
        if (first_record_bit) begin
          if (starts == 0) begin
            frame.pointer = POINTER_W'(index);
          end
          starts++;
          records_delivered++;
        end
      end
      if (starts > 0) begin
        seen_pointer++;
      end
      if (starts > 1) begin
        seen_many_starts++;
      end
      if (take > 0 && first_bit.size() > 0 && !first_bit[0]) begin
        seen_frame_straddle++;
      end
      stream_position += take;
      if (threshold && token.cap == P_MIN && take > 0) begin
        seen_cap_min++;
      end
      if (threshold && token.cap == P_MAX && take > 0) begin
        seen_cap_max++;
      end

      // The automatic modes queue nothing, and the frame holds its own record
      if (is_auto(token.mode)) begin
        if (!token.directed && $urandom_range(0, 9) == 0) begin
          draw_auto_flip(token);
          tokens[id] = token;
        end
        model_auto(token, frame);
      end

      // Append this crossing's record into the room left after the frame's share
      if (threshold) begin
        free = BUF_DEPTH * token.cap - stream.size();

        // Now and then a record that ends exactly at the room left, or one cell past it. The room
        // is a whole number of cells only now and then (never at P = 69), so a record fills it
        // whenever it is.
        near_full = free < EMPTY_W + ECODE_W * CELLS;
        if (!measuring && !token.directed && near_full && $urandom_range(0, 1) == 0) begin
          token.record = make_record(
              token.cnum,
              (free - EMPTY_W) / ECODE_W + (((free - EMPTY_W) / ECODE_W < CELLS &&
              (free - EMPTY_W) % ECODE_W != 0) ? $urandom_range(
                  0, 1) : 0)
          );
          token.length = EMPTY_W + ECODE_W * int'(token.record[TRUNC_BIT-1:CNUM_W]);
          tokens[id] = token;
          if (token.length == free) begin
            seen_exact_fit++;
          end
        end
        // Now and then an upset in the selector's map, count or length register, more often
        // with the queue nearly full, where the cut to the room and the map check meet
        if (!measuring && !token.directed &&
            $urandom_range(0, near_full ? 7 : 19) == 0) begin
          draw_flip(token, $urandom_range(0, 3) != 0, $urandom_range(0, 2) == 0, free, near_full);
          tokens[id] = token;
        end
        bits = cut_record(first_cells(received_record(token), cells_taken(token)), free, length,
                          cut);
        if (cut) begin
          frame.trunc = 1'b1;
          seen_cut++;
        end
        if (cut && (token.flip == FLIP_MAP_SET || token.flip == FLIP_MAP_CLEAR)) begin
          seen_queued_map_cut++;
        end
        if (count_disagrees(token)) begin
          bits[TRUNC_BIT] = 1'b1;
          frame.trunc     = 1'b1;
          seen_flip_flagged++;
        end
        if (measuring) begin
          measured_crossings++;
          measured_cut += int'(cut);
          measured_bits += longint'(token.length);
        end
        if ((stream_position + stream.size()) / 64 != (stream_position + stream.size() + length - 1) / 64) begin
          seen_row_straddle++;
        end
        for (int index = 0; index < length; index++) begin
          stream.push_back(bits[index]);
          first_bit.push_back(index == 0);
          owner.push_back(id);
        end
        records_appended++;
        if (stream.size() > BUF_DEPTH * token.cap) begin
          fail($sformatf("model: %0d bits queued, over BUF_DEPTH x P", stream.size()));
        end
        if (stream.size() + EMPTY_W + ECODE_W * 4 > BUF_DEPTH * token.cap) begin
          seen_full++;
        end
      end
    end
    expected[id] = frame;
  endtask

  // The model may choose the record's length from the room it finds, so the record is presented
  // from here, after the model has run. The selector hands over the record's body a cycle ahead of
  // its header, so the header bits follow one edge later.
  always @(posedge clk) begin
    if (rst_n && tok_valid[RECORD_POS-1]) begin
      model_token(tok_id[RECORD_POS-1]);
    end
    if (tok_valid[HEADER_POS-1]) begin
      record[CNUM_W-1:0] <= tokens[tok_id[HEADER_POS-1]].record[CNUM_W-1:0];
      record[LINK_BIT]   <= tokens[tok_id[HEADER_POS-1]].record[LINK_BIT];
      record[STROBE_BIT] <= tokens[tok_id[HEADER_POS-1]].record[STROBE_BIT];
    end
    if (tok_valid[RECORD_POS-1]) begin
      record[RECORD_W-1:MAP_LSB] <= tokens[tok_id[RECORD_POS-1]].record[RECORD_W-1:MAP_LSB];
      record[TRUNC_BIT] <= tokens[tok_id[RECORD_POS-1]].record[TRUNC_BIT];
      record[TRUNC_BIT-1:CNUM_W] <= COUNT_W'(flipped_count(tokens[tok_id[RECORD_POS-1]]));
      record[MAP_LSB+:CELLS] <= flipped_map(tokens[tok_id[RECORD_POS-1]]);
      record_length <= LENGTH_W'(flipped_length(tokens[tok_id[RECORD_POS-1]]));
      record_cells <= COUNT_W'(flipped_cells(tokens[tok_id[RECORD_POS-1]]));
      if (tokens[tok_id[RECORD_POS-1]].flip == FLIP_ABOVE) begin
        record[tokens[tok_id[RECORD_POS-1]].flip_bit] <= 1'b1;
      end
    end
  end

  // Compare the frame's outputs while they are presented
  always @(posedge clk) begin
    expect_t frame;
    hand_t   check;
    if (rst_n && tok_valid[OUT_POS]) begin
      frame = expected[tok_id[OUT_POS]];
      if (frame.data_frame) begin
        frames_checked++;
        if ((buf_payload & ~frame.spoiled) !== (frame.payload & ~frame.spoiled)) begin
          fail($sformatf(
               "token %0d: payload %h, expected %h", tok_id[OUT_POS], buf_payload, frame.payload));
        end
        if (frame.spoiled != '0) begin
          row_flip_frames++;
          if (buf_payload !== frame.payload) begin
            row_flip_frames_spoiled++;
          end
        end
        if (buf_pointer !== frame.pointer) begin
          fail($sformatf(
               "token %0d: pointer %h, expected %h", tok_id[OUT_POS], buf_pointer, frame.pointer));
        end
        if (buf_trunc !== frame.trunc) begin
          fail($sformatf(
               "token %0d: truncation flag %b, expected %b", tok_id[OUT_POS], buf_trunc, frame.trunc
               ));
        end
        if (buf_record !== frame.record) begin
          fail($sformatf(
               "token %0d: record choice %b, expected %b", tok_id[OUT_POS], buf_record, frame.record
               ));
        end
        if (frame.auto && buf_record_cut !== frame.record_cut) begin
          fail($sformatf(
               "token %0d: record cut %b, expected %b",
               tok_id[OUT_POS],
               buf_record_cut,
               frame.record_cut
               ));
        end
      end
      if (hand.exists(tok_id[OUT_POS])) begin
        check = hand[tok_id[OUT_POS]];
        hand_checked++;
        if (buf_payload !== check.payload) begin
          fail($sformatf("%s: payload %h, expected %h", check.name, buf_payload, check.payload));
        end
        if (buf_pointer !== check.pointer) begin
          fail($sformatf("%s: pointer %h, expected %h", check.name, buf_pointer, check.pointer));
        end
        if (buf_trunc !== check.trunc) begin
          fail($sformatf("%s: truncation flag %b, expected %b", check.name, buf_trunc, check.trunc
               ));
        end
        if (buf_record !== check.record) begin
          fail($sformatf("%s: record choice %b, expected %b", check.name, buf_record, check.record
               ));
        end
        if (check.auto && buf_record_cut !== check.record_cut) begin
          fail($sformatf(
               "%s: record cut %b, expected %b", check.name, buf_record_cut, check.record_cut));
        end
        hand.delete(tok_id[OUT_POS]);
      end
      expected.delete(tok_id[OUT_POS]);
      tokens.delete(tok_id[OUT_POS] - 1);
    end
    if (rst_n && upset && !upset_expected && !row_flip_expected) begin
      fail("upset reported with no upset injected");
    end
  end

  // Single flips in one copy of the triplicated state: the vote hides them and upset reports them
  localparam int OCC_W = $clog2(BUF_DEPTH * 511 + 1);
  localparam int ROW_ADDR_W = $clog2((BUF_DEPTH * MAX_LINKS * 32 + 63) / 64);
  localparam int INDEX_W = $clog2(BUF_DEPTH);
  localparam int POINTER_REG_W = ROW_ADDR_W + 6;
  localparam int APPEND_REG_W = ROW_ADDR_W + 9;
  localparam int DECISION_REG_W = 9 + 2 * OCC_W + 3;
  localparam int CUT_REG_W = COUNT_W + 1;

  bit          upset_seen;
  int          upsets_injected = 0;
  int          upsets_reported = 0;
  logic [63:0] flip_value;

  `define FLIP_COPY(path, width) \
    begin \
      flip_value = 64'(path.copy_b_reg) ^ (64'd1 << $urandom_range(0, (width) - 1)); \
      force path.copy_b_reg = flip_value[(width)-1:0]; \
      #1 release path.copy_b_reg; \
    end

  task automatic inject_upset();
    @(negedge clk);
    upset_expected = 1'b1;
    upset_seen = 1'b0;
    case ($urandom_range(
        0, 9
    ))
      0: `FLIP_COPY(dut.u_occupancy, OCC_W)
      1: `FLIP_COPY(dut.u_head, POINTER_REG_W)
      2: `FLIP_COPY(dut.u_tail, POINTER_REG_W)
      3: `FLIP_COPY(dut.u_append, APPEND_REG_W)
      4: `FLIP_COPY(dut.u_decision, DECISION_REG_W)
      5: `FLIP_COPY(dut.u_cut, CUT_REG_W)
      6: `FLIP_COPY(dut.u_pending_trunc, 1)
      7: `FLIP_COPY(dut.u_discard_seen, 1)
      8: `FLIP_COPY(dut.u_bounds.u_head_index, INDEX_W)
      default: `FLIP_COPY(dut.u_bounds.u_push_index, INDEX_W)
    endcase
    upsets_injected++;
    repeat (3) begin
      @(posedge clk);
      upset_seen |= upset;
    end
    if (upset_seen) begin
      upsets_reported++;
    end else begin
      fail("a flip in one copy was not reported");
    end
    upset_expected = 1'b0;
  endtask

  initial begin
    @(posedge rst_n);
    forever begin
      repeat ($urandom_range(500, 3000)) @(posedge clk);
      if (rst_n) begin
        inject_upset();
      end
    end
  end

  // Upsets in the write row
  //
  // While row_flips_on is set, every third token gets one bit of one write row copy flipped in one
  // of its write slots, taken in turn. The record being appended in that token may be spoiled, and
  // every other record must arrive intact. The turn stays on one of the first three slots until a
  // flip there meets a row write, because at the smallest size long records are too rare for the
  // turn to meet one by chance in every simulator.
  localparam int WRITE_POS = DECIDE_POS - 6;
  localparam int WRITE_SLOTS = (RECORD_W + 2 * 63) / 64 - 1;

  bit          row_flips_on = 1'b0;
  int          row_flips = 0;
  int          row_flips_reported = 0;
  int          row_flips_writing      [WRITE_SLOTS];
  int          row_flips_queued = 0;
  int          row_flip_turn = 0;
  int          row_flip_slot;
  int          row_flip_copy;
  int          row_flip_token;
  int          row_flip_last = -1;
  int          row_flip_older;
  logic [63:0] row_flip_value;

  `define FLIP_ROW(copy) \
    begin \
      row_flip_value = 64'(dut.u_write_row.copy) ^ (64'd1 << $urandom_range(0, ROW_ADDR_W - 1)); \
      force dut.u_write_row.copy = row_flip_value[ROW_ADDR_W-1:0]; \
      #1 release dut.u_write_row.copy; \
    end

  initial begin
    foreach (row_flips_writing[slot]) row_flips_writing[slot] = 0;
    forever begin
      @(negedge clk);
      row_flip_slot = row_flip_turn % WRITE_SLOTS;
      if (rst_n && row_flips_on && tok_valid[WRITE_POS+row_flip_slot] &&
          tok_id[WRITE_POS+row_flip_slot] % 3 == 0 &&
          tok_id[WRITE_POS+row_flip_slot] != row_flip_last) begin
        row_flip_token = tok_id[WRITE_POS+row_flip_slot];
        row_flip_last = row_flip_token;
        spoiled_record[row_flip_token-1] = 1'b1;
        row_flip_older = 0;
        foreach (first_bit[index]) begin
          if (first_bit[index] && owner[index] < row_flip_token - 1) begin
            row_flip_older++;
          end
        end
        row_flip_expected = 1'b1;
        row_flip_copy = $urandom_range(0, 2);
        case (row_flip_copy)
          0: `FLIP_ROW(copy_a_reg)
          1: `FLIP_ROW(copy_b_reg)
          default: `FLIP_ROW(copy_c_reg)
        endcase
        row_flips++;
        if (row_flip_slot > 2 || dut.write_en) begin
          row_flip_turn++;
        end
        if (dut.write_en) begin
          row_flips_writing[row_flip_slot]++;
          if (row_flip_older > 0) begin
            row_flips_queued++;
          end
        end
        @(posedge clk);
        if (upset) begin
          row_flips_reported++;
        end else begin
          fail("a flip in one write row copy was not reported");
        end
        @(negedge clk);
        row_flip_expected = 1'b0;
      end
    end
  end

  // The reader takes from the tail row register when it has caught up with the writer
  always @(posedge clk) begin
    if (rst_n && tok_valid[DECIDE_POS-9] && dut.read_tail_reg && dut.occupancy != 0 &&
        cfg_buf_mode == MODE_THRESHOLD) begin
      seen_tail_catch++;
    end
  end

  // Plan of the run: settings by phase
  task automatic plan_commit(input logic [2:0] mode, input int cap, input bit new_table);
    commit_mode     = mode;
    commit_cap      = cap;
    commit_auto_max = plan_auto_max;
    commit_table    = new_table;
    commit_wanted   = 1'b1;
  endtask

  // An automatic mode with a valid table: P from 69 + 7 x AUTO_MAX_CELLS up
  task automatic plan_auto(input logic [2:0] mode, input int cap, input int auto_max);
    commit_mode     = mode;
    commit_cap      = cap;
    commit_auto_max = auto_max;
    commit_table    = 1'b0;
    commit_wanted   = 1'b1;
  endtask

  task automatic wait_tokens(input int count);
    int started;
    started = next_id;
    while (next_id < started + count) begin
      @(posedge clk);
    end
  endtask

  task automatic run_phase(input real phase_load, input bit uniform, input int count);
    load            = phase_load;
    uniform_lengths = uniform;
    wait_tokens(count);
  endtask

  // Directed cases of a commit near an output link reset on R
  //
  // Five tokens settle the mode first, so that records are queued before R when it is threshold-sum.
  // Frame D = R + train_count must take no bits and has the truncation flag of the rule table, and
  // frame D + 1 takes the head of record D (or nothing once the mode is left) with the flag clear.
  // The other mode is the encoder or an automatic mode, which keeps its frames' records to itself:
  // with AUTO_MAX_CELLS 1 and P = 80, frame D + 1 of a commit that leaves for it carries record
  // D + 1 of one cell, and frame D carries the long record D unchosen and over P.
  localparam int CASE_CAP = 80;
  localparam int CASE_AUTO_MAX = 1;
  localparam int ENTER_CAP = 100;
  localparam int CHANGE_CAP = 110;
  localparam int SHORT_CELLS = 2;
  localparam int LONG_CELLS = 10;

  function automatic step_t blank_step(input string name, input int cells);
    step_t step;
    step.name          = name;
    step.out_reset     = 1'b0;
    step.train_count   = 0;
    step.commit        = 1'b0;
    step.mode          = MODE_ENCODER;
    step.cap           = CASE_CAP;
    step.auto_max      = CASE_AUTO_MAX;
    step.new_table     = 1'b0;
    step.cells         = cells;
    step.flip          = FLIP_NONE;
    step.flip_bit      = 0;
    step.check         = 1'b0;
    step.trunc         = 1'b0;
    step.take_previous = 1'b0;
    step.expect_record = 1'b0;
    step.expect_cut    = 1'b0;
    return step;
  endfunction

  task automatic add_case(input commit_kind_t kind, input int train_count, input int offset,
                          input logic [2:0] other);
    step_t step;
    string name;
    bit    flag;
    bit    threshold_after;
    bit    auto_after;
    name = $sformatf("%s on R + %0d, TRAIN_COUNT %0d, other mode %0d", kind.name(), offset,
                     train_count, other);

    // Frame D is flagged in every row of the table but a commit that enters on D
    flag = !(kind == COMMIT_ENTER && offset == train_count);
    threshold_after = kind != COMMIT_LEAVE;
    auto_after = kind == COMMIT_LEAVE && is_auto(other);

    // Settle
    step = blank_step(name, SHORT_CELLS);
    step.commit = 1'b1;
    step.mode = (kind == COMMIT_ENTER) ? other : MODE_THRESHOLD;
    script.push_back(step);
    repeat (4) script.push_back(blank_step(name, SHORT_CELLS));

    // R, the training run, D and D + 1
    for (int position = 0; position <= train_count + 1; position++) begin
      step = blank_step(name, position == train_count ? LONG_CELLS : SHORT_CELLS);
      step.out_reset = position == 0;
      step.train_count = train_count;
      if (kind != COMMIT_NONE && position == offset) begin
        step.commit = 1'b1;
        case (kind)
          COMMIT_ENTER: begin
            step.mode = MODE_THRESHOLD;
            step.cap  = ENTER_CAP;
          end
          COMMIT_LEAVE: begin
            step.mode = other;
          end
          default: begin
            step.mode = MODE_THRESHOLD;
            step.cap  = CHANGE_CAP;
          end
        endcase
      end
      if (position == train_count) begin
        step.check      = 1'b1;
        step.trunc      = flag;
        step.expect_cut = auto_after;
      end
      if (position == train_count + 1) begin
        step.check         = 1'b1;
        step.take_previous = threshold_after;
        if (auto_after) begin
          step.cells         = 1;
          step.expect_record = 1'b1;
        end
      end
      script.push_back(step);
    end
  endtask

  // Directed cases of the automatic modes
  //
  // AUTO_MAX_CELLS 3 and P = 104 hold records of up to five cells. Every frame is checked: the
  // record is chosen up to three cells, and a record whose map count, count field and length do
  // not all agree (a flip in the record's count, the count chain, the length or the map) or that
  // is longer than P after a flipped choice leaves as its header alone. The encoder mode first lets
  // any owed flag go.
  localparam int AUTO_CAP = 104;
  localparam int AUTO_MAX = 3;

  function automatic step_t auto_step(input string name, input int cells, input bit chosen,
                                      input bit cut);
    step_t step;
    step               = blank_step(name, cells);
    step.mode          = MODE_AUTO;
    step.cap           = AUTO_CAP;
    step.auto_max      = AUTO_MAX;
    step.check         = 1'b1;
    step.expect_record = chosen;
    step.expect_cut    = cut;
    return step;
  endfunction

  task automatic add_auto_cases(input logic [2:0] mode);
    step_t step;
    string name;
    name = $sformatf("mode %0d", mode);
    step = blank_step({name, " settle"}, 0);
    step.commit = 1'b1;
    script.push_back(step);
    script.push_back(blank_step({name, " settle"}, 0));

    step = auto_step({name, ", record of no cells"}, 0, 1'b1, 1'b0);
    step.commit = 1'b1;
    step.mode = mode;
    script.push_back(step);
    script.push_back(auto_step({name, ", record of one cell"}, 1, 1'b1, 1'b0));
    script.push_back(auto_step({name, ", record of AUTO_MAX_CELLS cells"}, AUTO_MAX, 1'b1, 1'b0));
    script.push_back(auto_step(
                     {name, ", record of AUTO_MAX_CELLS + 1 cells"}, AUTO_MAX + 1, 1'b0, 1'b0));
    script.push_back(auto_step({name, ", record of P bits unchosen"}, 5, 1'b0, 1'b0));
    script.push_back(auto_step({name, ", record over P unchosen"}, 6, 1'b0, 1'b1));

    // Count 2 read as 6
    step = auto_step({name, ", record count that disagrees"}, 2, 1'b1, 1'b1);
    step.flip = FLIP_COUNT;
    step.flip_bit = 2;
    script.push_back(step);

    // Count chain 1 read as 3, so the length is 90 and the choice sees 3 cells
    step = auto_step({name, ", count chain that disagrees"}, 1, 1'b1, 1'b1);
    step.flip = FLIP_CHAIN;
    step.flip_bit = 1;
    script.push_back(step);

    // Length 83 read as 82
    step = auto_step({name, ", length that disagrees"}, 2, 1'b1, 1'b1);
    step.flip = FLIP_LENGTH;
    step.flip_bit = 0;
    script.push_back(step);

    // Two cells and a third map bit set after the count was taken: count 2 and length 83 agree
    step = auto_step({name, ", map bit set after the count"}, 2, 1'b1, 1'b1);
    step.flip = FLIP_MAP_SET;
    step.flip_bit = 0;
    script.push_back(step);

    // Three cells and the highest map bit cleared: count 3 and length 90 against a map of two
    step = auto_step({name, ", map bit cleared after the count"}, 3, 1'b1, 1'b1);
    step.flip = FLIP_MAP_CLEAR;
    step.flip_bit = 2;
    script.push_back(step);

    // Seven cells (118 bits) chosen as three
    step = auto_step({name, ", record longer than P"}, 7, 1'b1, 1'b1);
    step.flip = FLIP_CELLS;
    step.flip_bit = 2;
    script.push_back(step);

    // Five cells (104 bits) chosen as one: exactly P, so whole
    step = auto_step({name, ", record of exactly P bits chosen"}, 5, 1'b1, 1'b0);
    step.flip = FLIP_CELLS;
    step.flip_bit = 2;
    script.push_back(step);

    // Three cells chosen as seven
    step = auto_step({name, ", record unchosen by a flip"}, 3, 1'b0, 1'b0);
    step.flip = FLIP_CELLS;
    step.flip_bit = 2;
    script.push_back(step);

    // AUTO_MAX_CELLS 0: only a record of no cells
    step = auto_step({name, ", AUTO_MAX_CELLS 0 with no cells"}, 0, 1'b1, 1'b0);
    step.commit = 1'b1;
    step.mode = mode;
    step.auto_max = 0;
    script.push_back(step);
    step = auto_step({name, ", AUTO_MAX_CELLS 0 with one cell"}, 1, 1'b0, 1'b0);
    step.auto_max = 0;
    script.push_back(step);
  endtask

  initial begin
    int cap;
    int auto_max;
    void'($urandom(SEED));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Commits of each kind on R, inside the training run and on D, then with no training, with
    // the encoder and with an automatic mode as the other mode. Then the automatic modes.
    for (int offset = 0; offset <= 3; offset++) begin
      add_case(COMMIT_ENTER, 3, offset, MODE_ENCODER);
      add_case(COMMIT_LEAVE, 3, offset, MODE_ENCODER);
      add_case(COMMIT_CHANGE, 3, offset, MODE_ENCODER);
      add_case(COMMIT_ENTER, 3, offset, offset % 2 ? MODE_AUTO_B : MODE_AUTO);
      add_case(COMMIT_LEAVE, 3, offset, offset % 2 ? MODE_AUTO : MODE_AUTO_B);
    end
    add_case(COMMIT_NONE, 3, 0, MODE_ENCODER);
    add_case(COMMIT_ENTER, 0, 0, MODE_ENCODER);
    add_case(COMMIT_LEAVE, 0, 0, MODE_ENCODER);
    add_case(COMMIT_CHANGE, 0, 0, MODE_ENCODER);
    add_case(COMMIT_NONE, 0, 0, MODE_ENCODER);
    add_case(COMMIT_ENTER, 0, 0, MODE_AUTO);
    add_case(COMMIT_LEAVE, 0, 0, MODE_AUTO_B);
    add_auto_cases(MODE_AUTO);
    add_auto_cases(MODE_AUTO_B);
    foreach (script[index]) begin
      if (script[index].check) hand_planned++;
    end
    while (script.size() > 0) begin
      @(posedge clk);
    end

    // Encoder mode, then the threshold-sum mode at the smallest P, light and heavy
    wait_tokens(6);
    plan_commit(MODE_THRESHOLD, P_MIN, 1'b0);
    run_phase(0.5, 1'b0, 80);
    run_phase(1.6, 1'b0, 80);

    // Largest P, near the bandwidth, then overloaded, then a table change at the same P
    plan_commit(MODE_THRESHOLD, P_MAX, 1'b0);
    run_phase(0.9, 1'b0, 120);
    run_phase(1.5, 1'b0, 80);
    plan_commit(MODE_THRESHOLD, P_MAX, 1'b1);
    run_phase(1.2, 1'b0, 60);

    // Write row upsets with older records queued, first a full queue and then long records
    plan_commit(MODE_THRESHOLD, 300 < P_MAX ? 300 : P_MAX, 1'b0);
    wait_tokens(1);
    // The smallest build meets long records rarely, so it runs the upsets three times as long
    row_flips_on = 1'b1;
    repeat (MAX_LINKS > 4 ? 1 : 3) begin
      run_phase(1.2, 1'b0, 240);
      run_phase(0.9, 1'b1, 240);
    end
    row_flips_on = 1'b0;

    // Leave for the automatic modes, at the largest and smallest AUTO_MAX_CELLS, and come back
    plan_auto(MODE_AUTO, P_AUTO_MAX, AUTO_MAX_LIMIT);
    run_phase(1.0, 1'b0, 150);
    plan_auto(MODE_AUTO_B, EMPTY_W, 0);
    run_phase(1.0, 1'b0, 60);
    plan_commit(MODE_THRESHOLD, P_MAX, 1'b0);
    run_phase(1.2, 1'b0, 40);
    plan_commit(MODE_ENCODER, P_MAX, 1'b0);
    run_phase(1.0, 1'b0, 10);
    plan_commit(MODE_THRESHOLD, 160 < P_MAX ? 160 : P_MAX, 1'b0);
    run_phase(0.2, 1'b0, 60);

    // Reset in mid-traffic, and a commit into the mode right after
    run_phase(1.3, 1'b1, 40);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    stream.delete();
    first_bit.delete();
    owner.delete();
    flag_owed     = 1'b0;
    plan_mode     = MODE_ENCODER;
    plan_cap      = 80;
    plan_auto_max = 0;
    train_left    = 0;
    commit_wanted = 1'b0;
    expected.delete();
    rst_n = 1'b1;
    plan_commit(MODE_THRESHOLD, 100, 1'b0);

    // Truncation rate at 90 % of the bandwidth, Poisson occupancy, largest P
    plan_commit(MODE_THRESHOLD, P_MAX, 1'b0);
    wait_tokens(1);
    load = 0.9;
    uniform_lengths = 1'b0;
    wait_tokens(L / SLOT + 1);
    measuring = 1'b1;
    wait_tokens(MEASURED_TOKENS);
    measuring = 1'b0;

    // Random phases for the rest
    while (next_id < TOKENS) begin
      cap = $urandom_range(P_MIN, P_MAX);
      auto_max = $urandom_range(0, AUTO_MAX_LIMIT);
      case ($urandom_range(
          0, 6
      ))
        0: plan_commit(MODE_THRESHOLD, cap, 1'b0);
        // A new table at the same P, unless P came from an automatic mode's wider table
        1: plan_commit(MODE_THRESHOLD, plan_cap < P_MAX ? plan_cap : P_MAX, 1'b1);
        2: plan_commit(MODE_ENCODER, cap, 1'b0);
        3:
        plan_auto($urandom_range(0, 1) ? MODE_AUTO : MODE_AUTO_B, $urandom_range(
                  EMPTY_W + ECODE_W * auto_max, P_AUTO_MAX), auto_max);
        default: plan_commit(MODE_THRESHOLD, $urandom_range(0, 1) ? P_MIN : P_MAX, 1'b0);
      endcase
      case ($urandom_range(
          0, 4
      ))
        0: run_phase(0.3, 1'b0, $urandom_range(20, 80));
        1: run_phase(0.9, 1'b0, $urandom_range(40, 120));
        2: run_phase(1.2, 1'b0, $urandom_range(20, 80));
        3: run_phase(2.0, 1'b0, $urandom_range(10, 40));
        default: run_phase(1.0, 1'b1, $urandom_range(20, 80));
      endcase
    end
    repeat (L + 2 * SLOT) @(posedge clk);

    $display("tb_mt_payload_buffer: MAX_LINKS %0d BUF_DEPTH %0d P %0d..%0d, %0d frames checked",
             MAX_LINKS, BUF_DEPTH, P_MIN, P_MAX, frames_checked);
    $display("  records appended %0d, record starts delivered %0d", records_appended,
             records_delivered);
    $display("  cut %0d, exact fit %0d, near full %0d, short %0d, empty %0d, tail catch %0d",
             seen_cut, seen_exact_fit, seen_full, seen_short, seen_empty, seen_tail_catch);
    $display("  row straddle %0d, frame straddle %0d, pointer %0d, several starts %0d",
             seen_row_straddle, seen_frame_straddle, seen_pointer, seen_many_starts);
    $display(
        "  leave %0d, new P %0d, new table %0d, enter %0d, reset without training %0d, training %0d",
        seen_leave, seen_change_cap, seen_change_table, seen_enter, seen_reset_zero, seen_training);
    $display("  frames at P = %0d: %0d, at P = %0d: %0d", P_MIN, seen_cap_min, P_MAX, seen_cap_max);
    $display("  upsets injected %0d, reported %0d", upsets_injected, upsets_reported);
    $display("  selector upsets at the port: count raised %0d, lowered %0d, length raised %0d,",
             seen_flip_raise[FLIP_COUNT], seen_flip_lower[FLIP_COUNT],
             seen_flip_raise[FLIP_LENGTH]);
    $display("    lowered %0d, past 48 cells %0d, past the room %0d, flagged %0d",
             seen_flip_lower[FLIP_LENGTH], seen_flip_over, seen_flip_room, seen_flip_flagged);
    $display("    map bits set %0d, cleared %0d, near full %0d, also cut to the room %0d",
             seen_queued_map_set, seen_queued_map_clear, seen_queued_map_full,
             seen_queued_map_cut);
    $display("  directed cases: %0d frames checked against hand values", hand_checked);
    $display("  automatic modes: %0d record frames, %0d latents frames, %0d at AUTO_MAX_CELLS,",
             seen_auto_record, seen_auto_latents, seen_auto_limit);
    $display(
        "    %0d one above, %0d records cut for disagreeing, %0d for length, %0d choices flipped,",
        seen_auto_above, seen_auto_disagree, seen_auto_long, seen_auto_choice_flip);
    $display("    %0d record bits set above the length, %0d map bits set and %0d cleared,",
             seen_auto_above_flip, seen_auto_map_set, seen_auto_map_clear);
    $display("    %0d frames in mode 7", seen_auto_b);
    $display(
        "  write row upsets %0d, reported %0d, frames with a spoilable record %0d, spoiled %0d",
        row_flips, row_flips_reported, row_flip_frames, row_flip_frames_spoiled);
    $display("  write row upsets that met a row write, by slot: %p, %0d of them with older records",
             row_flips_writing, row_flips_queued);
    $display("  at P = %0d and a mean record of %0.1f bits: %0d of %0d crossings truncated", P_MAX,
             real'(measured_bits) / measured_crossings, measured_cut, measured_crossings);

    if (frames_checked < TOKENS / 2) fail("too few frames checked");
    if (seen_cut == 0) fail("no record was cut");
    if (seen_exact_fit == 0) fail("no record filled the room exactly");
    if (seen_full == 0) fail("the buffer never came near full");
    if (seen_short == 0) fail("no frame found fewer than P bits");
    if (seen_empty == 0) fail("no frame found the buffer empty");
    if (seen_tail_catch == 0) fail("the reader never read the tail row register");
    if (seen_row_straddle == 0) fail("no record straddled two rows");
    if (seen_frame_straddle == 0) fail("no record straddled two frames");
    if (seen_many_starts == 0) fail("no frame held two record starts");
    if (seen_leave == 0 || seen_change_cap == 0 || seen_change_table == 0 || seen_enter == 0)
      fail("a commit case was not met");
    if (seen_reset_zero == 0 || seen_training == 0) fail("an output link reset case was not met");
    if (seen_cap_min == 0 || seen_cap_max == 0) fail("P was not used at both ends");
    if (upsets_injected < 10) fail("too few upsets injected");
    if (seen_flip_raise[FLIP_COUNT] < 10 || seen_flip_raise[FLIP_LENGTH] < 10 ||
        seen_flip_lower[FLIP_COUNT] == 0 || seen_flip_lower[FLIP_LENGTH] == 0 ||
        seen_flip_over == 0 || seen_flip_room == 0 ||
        seen_flip_flagged != seen_flip_raise[FLIP_COUNT] + seen_flip_raise[FLIP_LENGTH] +
        seen_flip_lower[FLIP_COUNT] + seen_flip_lower[FLIP_LENGTH] + seen_queued_map_set +
        seen_queued_map_clear)
      fail("a case of the selector upsets was not met");
    if (seen_queued_map_set < 10 || seen_queued_map_clear < 10 || seen_queued_map_full < 4 ||
        seen_queued_map_cut == 0)
      fail("a case of the map upsets of queued records was not met");
    if (seen_auto_record < 100 || seen_auto_latents < 100 || seen_auto_limit == 0 ||
        seen_auto_above == 0 || seen_auto_disagree == 0 || seen_auto_long == 0 ||
        seen_auto_choice_flip == 0 || seen_auto_above_flip == 0 || seen_auto_map_set < 4 ||
        seen_auto_map_clear < 4 || seen_auto_b == 0)
      fail("a case of the automatic modes was not met");
    if (row_flips_writing[0] == 0 || row_flips_writing[1] == 0 || row_flips_writing[2] == 0)
      fail("a write row upset in one of the first three write slots was not met");
    if (row_flips_queued < 20) fail("too few write row upsets with older records queued");
    if (hand_planned != 2 * 27 + 2 * 16 || hand_expected != hand_planned ||
        hand_checked != hand_expected)
      fail($sformatf("%0d of %0d directed frames checked", hand_checked, hand_expected));
    if (measured_crossings < MEASURED_TOKENS * 9 / 10)
      fail("truncation rate measured on too few crossings");
    if (measured_cut * 1000 >= measured_crossings)
      fail("1 in 1,000 or more crossings truncated at 90 % of the bandwidth");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_payload_buffer: %0d errors", errors);
    end
    $display("PASS tb_mt_payload_buffer");
    $finish;
  end

endmodule
