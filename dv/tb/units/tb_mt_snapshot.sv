// Unit testbench of the snapshot buffer
`include "mt_defs.vh"

module tb_mt_snapshot;

  parameter int MAX_LINKS = 13;
  parameter int SEED = 1;
  parameter int RANDOM_RUNS = 40;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINKS = `MT_IN_LINKS;
  localparam int LINK_W = `MT_LINK_W;
  localparam int FRAME_W = MAX_LINKS * LINK_W;
  localparam int EVENTS = `MT_FRAME_COUNTERS;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int DEPTH = `MT_SNAPSHOT_DEPTH;
  localparam int ENTRY_BYTES = `MT_SNAPSHOT_BYTES_PER_ENTRY;
  localparam int PACK_POS = `MT_TP_PACK;
  // Token ages of the specification's rows: input rows from cycle 1 to cycle 7 of the token,
  // output rows from S + 4 to S + 11, S being the frame strobe at age L
  localparam int INPUT_START = 1;
  localparam int INPUT_END = 7;
  localparam int OUTPUT_START = L + 4;
  localparam int OUTPUT_END = L + 11;
  localparam int LINK_ERROR_AGE = 4;
  localparam int EVENT_AGE = L + 4;
  localparam int LINE = OUTPUT_END + 1;
  localparam int TOKENS = 1024;

  localparam int ARMED = `MT_SNAPSHOT_STATUS_ARMED;
  localparam int TRIGGERED = `MT_SNAPSHOT_STATUS_TRIGGERED;
  localparam int DONE = `MT_SNAPSHOT_STATUS_DONE;
  localparam int READ_REFUSED = `MT_SNAPSHOT_STATUS_READ_REFUSED;
  localparam int ARM_REFUSED = `MT_SNAPSHOT_STATUS_ARM_REFUSED;

  typedef logic [7:0] entry_t[ENTRY_BYTES];

  // One token: its input words and its output frame
  typedef struct {
    int                      crossing;
    bit                      crossing_reset;
    logic [LINKS*LINK_W-1:0] words;
    bit                      words_valid;
    logic [LINKS-1:0]        parity_fail;
    logic [LINKS-1:0]        predict_fail;
    logic [LINKS-1:0]        link_error;
    logic [FRAME_W-1:0]      frame;
    bit                      training;
    logic [EVENTS-1:0]       flags;
  } token_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic [             L:0] tok_valid = '0;
  logic                    tok_crossing_reset = 1'b0;
  logic [            11:0] cnum_next = '0;
  logic [       LINKS-1:0] link_error = '0;
  logic [LINKS*LINK_W-1:0] captured_word = '0;
  logic                    captured_valid = 1'b0;
  logic [       LINKS-1:0] captured_parity_fail = '0;
  logic [       LINKS-1:0] captured_predict_fail = '0;
  logic [     FRAME_W-1:0] m_link_data = '0;
  logic                    m_link_strobe = 1'b0;
  logic                    frame_training = 1'b0;
  logic [      EVENTS-1:0] frame_event = '0;
  logic [            11:0] frame_crossing = '0;
  logic                    cfg_snapshot_source = 1'b0;
  logic [             6:0] cfg_snapshot_trigger = '0;
  logic [             3:0] cfg_snapshot_post = '0;
  logic [            11:0] cfg_snapshot_crossing = '0;
  logic                    snapshot_arm = 1'b0;
  logic                    snapshot_trigger = 1'b0;
  logic                    snapshot_stop = 1'b0;
  logic                    snapshot_win_read = 1'b0;
  logic [            10:0] snapshot_win_addr = '0;
  logic [             7:0] snapshot_win_rdata;
  logic [             4:0] snapshot_status;
  logic [             3:0] snapshot_trigger_entry;
  logic [             4:0] snapshot_valid;
  logic [             3:0] snapshot_next;
  logic [            11:0] snapshot_trigger_crossing;
  logic                    snapshot_upset;

  always #1 clk = ~clk;

  mt_snapshot #(
      .MAX_LINKS(MAX_LINKS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tok_valid                (tok_valid),
      .tok_crossing_reset       (tok_crossing_reset),
      .cnum_next                (cnum_next),
      .link_error               (link_error),
      .captured_word            (captured_word),
      .captured_valid           (captured_valid),
      .captured_parity_fail     (captured_parity_fail),
      .captured_predict_fail    (captured_predict_fail),
      .m_link_data              (m_link_data),
      .m_link_strobe            (m_link_strobe),
      .frame_training           (frame_training),
      .frame_event              (frame_event),
      .frame_crossing           (frame_crossing),
      .cfg_snapshot_source      (cfg_snapshot_source),
      .cfg_snapshot_trigger     (cfg_snapshot_trigger),
      .cfg_snapshot_post        (cfg_snapshot_post),
      .cfg_snapshot_crossing    (cfg_snapshot_crossing),
      .snapshot_arm             (snapshot_arm),
      .snapshot_trigger         (snapshot_trigger),
      .snapshot_stop            (snapshot_stop),
      .snapshot_win_read        (snapshot_win_read),
      .snapshot_win_addr        (snapshot_win_addr),
      .snapshot_win_rdata       (snapshot_win_rdata),
      .snapshot_status          (snapshot_status),
      .snapshot_trigger_entry   (snapshot_trigger_entry),
      .snapshot_valid           (snapshot_valid),
      .snapshot_next            (snapshot_next),
      .snapshot_trigger_crossing(snapshot_trigger_crossing),
      .snapshot_upset           (snapshot_upset)
  );

  // Stimulus state
  token_t tokens                     [TOKENS];
  int     token_count = 0;
  int     line_token                 [LINE+1];
  bit     line_valid                 [LINE+1];
  int     phase = SLOT - 1;
  bit     tokens_on = 1'b0;
  int     next_crossing = 0;
  int     cycle = 0;
  int     errors = 0;

  // Requests for the next cycle
  bit     request_arm = 1'b0;
  bit     request_trigger = 1'b0;
  bit     request_stop = 1'b0;
  bit     request_read = 1'b0;
  int     request_entry = 0;
  int     request_byte = 0;
  bit     request_reset = 1'b0;
  int     crossing_reset_percent = 5;

  // Reference model, from the specification
  bit m_armed, m_triggered, m_done, m_read_refused, m_arm_refused;
  bit m_pending, m_capturing;
  int m_pointer, m_valid, m_trigger_entry, m_post_left, m_trigger_crossing;
  bit m_source;
  int m_trigger, m_post, m_crossing;
  int           m_token;
  entry_t       m_entries                    [DEPTH];
  logic   [7:0] m_rdata;
  bit           m_rdata_known = 1'b0;

  // What the checks saw
  int           seen_trigger_kind            [    2] [7];
  int           seen_manual                  [    2];
  int           seen_refused                 [    2];
  int           seen_reads_served = 0;
  int           seen_reads_nonzero = 0;
  int           seen_reads_empty = 0;
  int           seen_reads_armed = 0;
  int           seen_done_by_post            [   16];
  int           seen_stops_mid = 0;
  int           seen_stops_at_end = 0;
  int           seen_stops_full = 0;
  int           seen_first_entry_trigger = 0;
  int           seen_rearm = 0;
  int           seen_resets_armed = 0;
  int           seen_entries                 [    2];

  function automatic int crossing_after(int crossing, int step);
    return (crossing + step) % CROSSINGS;
  endfunction

  // Entry bytes of the specification's layouts
  function automatic entry_t input_entry(token_t t);
    entry_t e;
    foreach (e[b]) e[b] = 8'h00;
    for (int j = 0; j < LINKS; j++) begin
      for (int k = 0; k < 4; k++) e[4*j+k] = t.words[32*j+8*k+:8];
    end
    e[56] = t.crossing[7:0];
    e[57] = {4'h0, 4'(t.crossing >> 8)};
    e[58] = {7'h00, t.words_valid};
    e[59] = t.parity_fail[7:0];
    e[60] = {4'h0, t.parity_fail[11:8]};
    e[61] = t.predict_fail[7:0];
    e[62] = {4'h0, t.predict_fail[11:8]};
    return e;
  endfunction

  function automatic entry_t output_entry(token_t t);
    entry_t e;
    foreach (e[b]) e[b] = 8'h00;
    for (int k = 0; k < MAX_LINKS; k++) begin
      for (int n = 0; n < 4; n++) e[4*k+n] = t.frame[32*k+8*n+:8];
    end
    e[56] = t.crossing[7:0];
    e[57] = {4'h0, 4'(t.crossing >> 8)};
    e[58] = t.training ? 8'h01 : {2'b00, t.flags[4], t.flags[3], t.flags[2], t.flags[1], t.flags[0], 1'b0};
    return e;
  endfunction

  // Trigger kinds that hold for the entry, bit k for kind k
  function automatic int kinds_of(token_t t, bit source, int crossing);
    int kinds = 0;
    if (t.crossing == crossing) kinds |= 1;
    if (!source) begin
      if (t.link_error != '0) kinds |= 2;
    end else if (!t.training) begin
      for (int k = 0; k < EVENTS; k++) if (t.flags[k]) kinds |= 1 << (k + 2);
    end
    return kinds;
  endfunction

  function automatic bit arm_refused_by(bit source, int trigger);
    return source ? trigger[1] : ((trigger & 7'h7C) != 0);
  endfunction

  task automatic model_reset();
    m_armed = 0;
    m_triggered = 0;
    m_done = 0;
    m_read_refused = 0;
    m_arm_refused = 0;
    m_pending = 0;
    m_capturing = 0;
    m_pointer = 0;
    m_valid = 0;
    m_trigger_entry = 0;
    m_post_left = 0;
    m_trigger_crossing = 0;
    m_source = 0;
    m_trigger = 0;
    m_post = 0;
    m_crossing = 0;
    m_rdata_known = 0;
  endtask

  // One cycle of the model, with the inputs of that cycle
  task automatic model_step();
    bit armed_before = m_armed;
    int pointer_before = m_pointer;
    int valid_before = m_valid;
    int start_age = m_source ? OUTPUT_START : INPUT_START;
    int end_age = m_source ? OUTPUT_END : INPUT_END;
    if (!rst_n) begin
      model_reset();
      return;
    end
    if (line_valid[start_age] && m_armed) begin
      m_capturing = 1;
      m_token = line_token[start_age];
    end
    if (line_valid[end_age] && m_capturing) begin
      token_t t = tokens[m_token%TOKENS];
      int kinds = kinds_of(t, m_source, m_crossing) & m_trigger;
      m_entries[m_pointer] = m_source ? output_entry(t) : input_entry(t);
      seen_entries[m_source]++;
      m_capturing = 0;
      if (!m_triggered && (m_pending || kinds != 0)) begin
        if (m_pending) seen_manual[m_source]++;
        for (int k = 0; k < 7; k++) if (kinds[k]) seen_trigger_kind[m_source][k]++;
        if (m_valid == 0) seen_first_entry_trigger++;
        m_triggered = 1;
        m_pending = 0;
        m_trigger_entry = m_pointer;
        m_trigger_crossing = t.crossing;
        m_post_left = m_post;
        if (m_post == 0) begin
          m_armed = 0;
          m_done  = 1;
          seen_done_by_post[0]++;
        end
      end else if (m_triggered) begin
        m_post_left--;
        if (m_post_left == 0) begin
          m_armed = 0;
          m_done  = 1;
          seen_done_by_post[m_post]++;
        end
      end
      m_pointer = (m_pointer + 1) % DEPTH;
      if (m_valid < DEPTH) m_valid++;
      if (snapshot_stop && m_armed) seen_stops_at_end++;
    end
    if (snapshot_arm) begin
      if (arm_refused_by(cfg_snapshot_source, int'(cfg_snapshot_trigger))) begin
        m_arm_refused = 1;
        seen_refused[cfg_snapshot_source]++;
      end else begin
        if (m_armed) seen_rearm++;
        m_armed = 1;
        m_triggered = 0;
        m_done = 0;
        m_read_refused = 0;
        m_arm_refused = 0;
        m_pending = 0;
        m_capturing = 0;
        m_pointer = 0;
        m_valid = 0;
        m_trigger_entry = 0;
        m_post_left = 0;
        m_trigger_crossing = 0;
        m_source = cfg_snapshot_source;
        m_trigger = int'(cfg_snapshot_trigger);
        m_post = int'(cfg_snapshot_post);
        m_crossing = int'(cfg_snapshot_crossing);
      end
    end
    if (snapshot_trigger && m_armed && !m_triggered) m_pending = 1;
    if (snapshot_stop && m_armed) begin
      if (m_capturing) begin
        seen_stops_mid++;
        // The oldest of a full ring is the entry being overwritten
        if (m_valid == DEPTH) begin
          m_valid = DEPTH - 1;
          seen_stops_full++;
        end
      end
      m_armed = 0;
      m_done = 1;
      m_pending = 0;
      m_capturing = 0;
    end
    if (snapshot_win_read) begin
      int entry = int'(snapshot_win_addr[10:7]);
      int byte_index = int'(snapshot_win_addr[6:0]);
      int distance = (pointer_before - 1 - entry + 2 * DEPTH) % DEPTH;
      m_rdata_known = 1;
      if (armed_before) begin
        m_read_refused = 1;
        m_rdata = 8'h00;
        seen_reads_armed++;
      end else if (distance < valid_before) begin
        m_rdata = m_entries[entry][byte_index];
        seen_reads_served++;
        if (m_rdata != 0) seen_reads_nonzero++;
      end else begin
        m_rdata = 8'h00;
        seen_reads_empty++;
      end
    end
  endtask

  task automatic check();
    logic [4:0] want_status;
    want_status = {m_arm_refused, m_read_refused, m_done, m_triggered, m_armed};
    if (snapshot_status !== want_status || snapshot_valid !== 5'(m_valid) ||
        snapshot_next !== 4'(m_pointer) || snapshot_trigger_entry !== 4'(m_trigger_entry) ||
        snapshot_trigger_crossing !== 12'(m_trigger_crossing)) begin
      errors++;
      if (errors <= 20) begin
        $error(
            "cycle %0d: status %b valid %0d next %0d trigger entry %0d crossing %0d, expected %b %0d %0d %0d %0d",
            cycle, snapshot_status, snapshot_valid, snapshot_next, snapshot_trigger_entry,
            snapshot_trigger_crossing, want_status, m_valid, m_pointer, m_trigger_entry,
            m_trigger_crossing);
      end
    end
    if (m_rdata_known && snapshot_win_rdata !== m_rdata) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: window byte %02h, expected %02h", cycle, snapshot_win_rdata, m_rdata);
      end
    end
    if (snapshot_upset !== 1'b0 && rst_n) begin
      errors++;
      $error("cycle %0d: upset without a flip", cycle);
    end
  endtask

  // A new token with random contents
  function automatic token_t new_token(int crossing, bit crossing_reset);
    token_t t;
    t.crossing = crossing;
    t.crossing_reset = crossing_reset;
    for (int j = 0; j < LINKS; j++) t.words[32*j+:32] = $urandom;
    t.words_valid  = ($urandom_range(0, 9) != 0);
    t.parity_fail  = ($urandom_range(0, 3) == 0) ? LINKS'($urandom) : '0;
    t.predict_fail = ($urandom_range(0, 3) == 0) ? LINKS'($urandom) : '0;
    t.link_error   = ($urandom_range(0, 7) == 0) ? LINKS'(1 << $urandom_range(0, LINKS - 1)) : '0;
    for (int k = 0; k < MAX_LINKS; k++) t.frame[32*k+:32] = $urandom;
    t.training = ($urandom_range(0, 9) == 0);
    t.flags = '0;
    for (int k = 0; k < EVENTS; k++) t.flags[k] = ($urandom_range(0, 11) == 0);
    return t;
  endfunction

  // Drive one cycle, let the edge pass, run the model and check the state after it
  task automatic tick();
    // advance the token line
    for (int age = LINE; age > 0; age--) begin
      line_valid[age] = line_valid[age-1];
      line_token[age] = line_token[age-1];
    end
    phase = (phase + 1) % SLOT;
    line_valid[0] = tokens_on && phase == 0;
    if (line_valid[0]) begin
      bit crossing_reset = $urandom_range(0, 99) < crossing_reset_percent;
      int crossing = crossing_reset ? 0 : next_crossing;
      tokens[token_count%TOKENS] = new_token(crossing, crossing_reset);
      line_token[0] = token_count;
      token_count++;
      tok_crossing_reset = crossing_reset;
      next_crossing = crossing_after(crossing, 1);
    end else begin
      // between tokens the number of the next token, as the time base keeps it
      tok_crossing_reset = 1'b0;
      cnum_next = 12'(next_crossing);
    end
    for (int age = 0; age <= L; age++) tok_valid[age] = line_valid[age];

    // input words from cycle 1, link errors from cycle 4
    if (line_valid[INPUT_START]) begin
      token_t t = tokens[line_token[INPUT_START]%TOKENS];
      captured_word = t.words;
      captured_valid = t.words_valid;
      captured_parity_fail = t.parity_fail;
      captured_predict_fail = t.predict_fail;
    end
    if (line_valid[LINK_ERROR_AGE]) begin
      link_error = tokens[line_token[LINK_ERROR_AGE]%TOKENS].link_error;
    end

    // output frame: training flag at 58, frame and crossing from the strobe, flags at S + 4
    frame_training = line_valid[PACK_POS] && tokens[line_token[PACK_POS]%TOKENS].training;
    m_link_strobe  = line_valid[L];
    if (line_valid[L]) begin
      token_t t = tokens[line_token[L]%TOKENS];
      m_link_data = t.frame;
      frame_crossing = 12'(t.crossing);
    end
    if (line_valid[EVENT_AGE]) begin
      token_t t = tokens[line_token[EVENT_AGE]%TOKENS];
      frame_event = t.training ? '0 : t.flags;
    end else begin
      frame_event = '0;
    end

    // requests
    rst_n = !request_reset;
    snapshot_arm = request_arm;
    snapshot_trigger = request_trigger;
    snapshot_stop = request_stop;
    snapshot_win_read = request_read;
    snapshot_win_addr = {4'(request_entry), 7'(request_byte)};
    request_arm = 0;
    request_trigger = 0;
    request_stop = 0;
    request_read = 0;

    @(posedge clk);
    model_step();
    @(negedge clk);
    cycle++;
    if (rst_n) check();
  endtask

  // The phase of the cycle that the next tick drives
  function automatic int upcoming_phase();
    return (phase + 1) % SLOT;
  endfunction

  task automatic wait_phase(int want);
    while (upcoming_phase() != want) tick();
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // Control writes are applied at slot phases 3 to 9
  task automatic control(bit arm, bit trigger, bit stop, int at_phase);
    wait_phase(at_phase);
    request_arm = arm;
    request_trigger = trigger;
    request_stop = stop;
    tick();
  endtask

  task automatic arm(bit source, int trigger, int post, int crossing, int at_phase,
                     bit with_trigger = 0, bit with_stop = 0);
    cfg_snapshot_source = source;
    cfg_snapshot_trigger = 7'(trigger);
    cfg_snapshot_post = 4'(post);
    cfg_snapshot_crossing = 12'(crossing);
    control(1, with_trigger, with_stop, at_phase);
  endtask

  task automatic wait_not_armed(int limit);
    int waited = 0;
    while (m_armed && waited < limit) begin
      tick();
      waited++;
    end
    if (m_armed) begin
      errors++;
      $error("run still armed after %0d cycles", limit);
    end
  endtask

  task automatic read(int entry, int byte_index, int gap = 0);
    request_read  = 1;
    request_entry = entry;
    request_byte  = byte_index;
    tick();
    ticks(gap);
  endtask

  // Every byte of every entry, with random gaps between some reads
  task automatic read_all();
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int b = 0; b < ENTRY_BYTES; b++) read(entry, b, ($urandom_range(0, 15) == 0) ? 2 : 0);
    end
  endtask

  task automatic read_some(int count);
    repeat (count) read($urandom_range(0, DEPTH - 1), $urandom_range(0, ENTRY_BYTES - 1));
  endtask

  task automatic reset(int cycles);
    request_reset = 1;
    ticks(cycles);
    request_reset = 0;
    tick();
  endtask

  initial begin
    void'($urandom(SEED));
    model_reset();
    for (int age = 0; age <= LINE; age++) begin
      line_valid[age] = 0;
      line_token[age] = 0;
    end
    repeat (3) @(negedge clk);
    reset(4);

    // Empty buffer after reset: status 0 and every byte reads 0
    ticks(20);
    tokens_on = 1;
    ticks(2 * SLOT);
    for (int b = 0; b < ENTRY_BYTES; b += 9) read(b % DEPTH, b);

    // Input words, crossing trigger, 3 entries after it
    arm(0, 7'h01, 3, crossing_after(next_crossing, 20), 5);
    wait_not_armed(40 * SLOT);
    read_all();

    // Input words, link trigger, the trigger entry last
    crossing_reset_percent = 0;
    arm(0, 7'h02, 0, 0, 4);
    wait_not_armed(60 * SLOT);
    read_all();

    // Output frames, each flag kind and the self-check, 15 entries after the trigger
    for (int kind = 2; kind <= 6; kind++) begin
      arm(1, 1 << kind, 15, 0, 3 + kind);
      wait_not_armed(300 * SLOT);
      read_some(300);
    end

    // Output frames, crossing trigger, read every byte
    arm(1, 7'h01, 5, crossing_after(next_crossing, 25), 9);
    wait_not_armed(60 * SLOT);
    read_all();
    crossing_reset_percent = 5;

    // Manual trigger written with the arm: the first entry of the run takes it
    arm(0, 7'h00, 2, 0, 6, 1);
    wait_not_armed(10 * SLOT);
    read_some(200);
    arm(1, 7'h00, 0, 0, 3, 1);
    wait_not_armed(10 * SLOT);
    read_some(200);

    // Manual trigger after some entries, both sources
    arm(0, 7'h00, 4, 0, 7);
    ticks(20 * SLOT);
    control(0, 1, 0, 5);
    wait_not_armed(10 * SLOT);
    read_all();
    arm(1, 7'h00, 15, 0, 8);
    ticks(6 * SLOT);
    control(0, 1, 0, 9);
    ticks(3 * SLOT);
    control(0, 1, 0, 4);
    wait_not_armed(20 * SLOT);
    read_all();

    // Refused arms: nothing but the sticky bit changes, during a run and after it
    arm(0, 7'h00, 1, 0, 4);
    ticks(3 * SLOT);
    for (int kind = 2; kind <= 6; kind++) arm(0, (1 << kind) | 1, 1, 0, 5);
    arm(1, 7'h02, 1, 0, 6);
    arm(1, 7'h7F, 1, 0, 7);
    read_some(20);
    control(0, 1, 0, 3);
    wait_not_armed(5 * SLOT);
    arm(0, 7'h7F, 3, 0, 3);
    read_some(100);

    // Stops: mid-entry on both sources, in the cycle an input entry ends, on a full ring
    arm(0, 7'h00, 0, 0, 3);
    ticks(5 * SLOT);
    control(0, 0, 1, 4);
    read_all();
    arm(1, 7'h00, 0, 0, 3);
    ticks(5 * SLOT);
    control(0, 0, 1, 7);
    read_all();
    arm(0, 7'h00, 0, 0, 3);
    ticks(7 * SLOT);
    control(0, 0, 1, INPUT_END);
    read_all();
    arm(0, 7'h00, 0, 0, 8);
    ticks(20 * SLOT);
    control(0, 0, 1, 5);
    read_all();
    arm(1, 7'h00, 0, 0, 3);
    ticks(20 * SLOT);
    control(0, 0, 1, 6);
    read_some(300);
    // triggered, then stopped before the post entries are in
    arm(0, 7'h00, 9, 0, 3, 1);
    ticks(4 * SLOT);
    control(0, 0, 1, 9);
    read_some(300);
    // arm, trigger and stop in one write: done with nothing written
    arm(1, 7'h00, 3, 0, 5, 1, 1);
    read_some(50);

    // Arming again: during a run, and right after one on the other source
    arm(0, 7'h00, 0, 0, 3);
    ticks(10 * SLOT);
    arm(1, 7'h04, 1, 0, 5);
    ticks(4 * SLOT);
    arm(0, 7'h01, 2, crossing_after(next_crossing, 3), 7);
    wait_not_armed(10 * SLOT);
    arm(1, 7'h00, 1, 0, 3, 1);
    wait_not_armed(10 * SLOT);
    read_all();

    // Reads while armed are refused until the next arm
    arm(0, 7'h00, 15, 0, 4);
    ticks(3 * SLOT);
    read_some(30);
    control(0, 1, 0, 6);
    ticks(2 * SLOT);
    read_some(30);
    wait_not_armed(20 * SLOT);
    read_some(100);
    arm(1, 7'h00, 0, 0, 4, 1);
    wait_not_armed(5 * SLOT);
    read_some(100);

    // Reset in mid-capture, then a run after it
    arm(1, 7'h00, 3, 0, 3);
    ticks(5 * SLOT + 7);
    seen_resets_armed++;
    reset(3);
    read_some(100);
    arm(0, 7'h00, 3, 0, 5);
    ticks(2 * SLOT + 3);
    seen_resets_armed++;
    reset(1);
    read_some(50);

    // Random runs: random settings, controls and reads
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      bit source;
      int trigger;
      source  = 1'($urandom_range(0, 1));
      trigger = $urandom_range(0, 127);
      if ($urandom_range(0, 3) != 0) trigger &= source ? 7'h7D : 7'h03;
      if ((trigger & 1) && $urandom_range(0, 1)) trigger &= 7'h7E;
      arm(source, trigger, $urandom_range(0, 15), crossing_after(
          next_crossing, $urandom_range(0, 40)), $urandom_range(3, 9), $urandom_range(0, 7) == 0);
      for (int step = 0; step < 60 && m_armed; step++) begin
        case ($urandom_range(
            0, 19
        ))
          0: control(0, 1, 0, $urandom_range(3, 9));
          1: if ($urandom_range(0, 3) == 0) control(0, 0, 1, $urandom_range(3, 9));
          2: read_some(1);
          default: ticks($urandom_range(1, 2 * SLOT));
        endcase
      end
      if (m_armed && $urandom_range(0, 1)) control(0, 0, 1, $urandom_range(3, 9));
      wait_not_armed(400 * SLOT);
      read_some(150);
    end

    ticks(2 * SLOT);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);

    $display("MAX_LINKS %0d: %0d cycles, %0d tokens, entries input %0d output %0d", MAX_LINKS,
             cycle, token_count, seen_entries[0], seen_entries[1]);
    $display("triggers input %p output %p, manual %p, refused arms %p", seen_trigger_kind[0],
             seen_trigger_kind[1], seen_manual, seen_refused);
    $display(
        "reads served %0d (%0d nonzero), empty %0d, refused %0d; stops mid %0d at end %0d full %0d",
        seen_reads_served, seen_reads_nonzero, seen_reads_empty, seen_reads_armed, seen_stops_mid,
        seen_stops_at_end, seen_stops_full);
    $display("done by post count %p, first-entry triggers %0d, arms again %0d", seen_done_by_post,
             seen_first_entry_trigger, seen_rearm);
    if (seen_trigger_kind[0][0] == 0 || seen_trigger_kind[0][1] == 0)
      $fatal(1, "an input trigger kind never fired");
    for (int k = 0; k < 7; k++) begin
      if (k != 1 && seen_trigger_kind[1][k] == 0)
        $fatal(1, "output trigger kind %0d never fired", k);
    end
    if (seen_manual[0] == 0 || seen_manual[1] == 0) $fatal(1, "a manual trigger was not taken");
    if (seen_refused[0] == 0 || seen_refused[1] == 0) $fatal(1, "no refused arm on a source");
    if (seen_done_by_post[0] == 0 || seen_done_by_post[15] == 0)
      $fatal(1, "no run done with post count 0 and 15");
    if (seen_stops_mid == 0 || seen_stops_at_end == 0 || seen_stops_full == 0)
      $fatal(1, "a stop case was not reached");
    if (seen_first_entry_trigger == 0 || seen_rearm == 0) $fatal(1, "a run case was not reached");
    if (seen_reads_nonzero < 1000 || seen_reads_empty == 0 || seen_reads_armed == 0)
      $fatal(1, "too few window reads of a kind");
    $display("PASS tb_mt_snapshot");
    $finish;
  end

endmodule
