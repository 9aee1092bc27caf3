// Unit testbench of the time base against a reference model of the slot rules
`include "mt_defs.vh"

module tb_mt_time_base;

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int LINKS = `MT_IN_LINKS;
  localparam int TAG_W = `MT_TAG_W;
  localparam int POS_TAG = `MT_TP_CELLS;
  localparam int POS_PACK = `MT_TP_PACK;
  localparam int POS_RESTART = 2;
  localparam int CNUM_HOLD = SLOT - 1;
  localparam logic [7:0] IDLE = `MT_FCMD_IDLE;
  localparam logic [7:0] CROSSING_RESET = `MT_FCMD_CROSSING_RESET;
  localparam logic [7:0] ORBIT_RESET = `MT_FCMD_ORBIT_RESET;
  localparam logic [7:0] IN_RESET = `MT_FCMD_IN_LINK_RESET;
  localparam logic [7:0] OUT_RESET = `MT_FCMD_OUT_LINK_RESET;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_link_strobe = 1'b0;
  logic [            7:0] s_fast_cmd = '0;
  logic [            3:0] cfg_tag_offset = '0;
  logic [      LINKS-1:0] link_deliver = '0;
  logic [LINKS*TAG_W-1:0] link_tag = '0;
  logic [      LINKS-1:0] link_error = '0;
  logic                   commit_fire = 1'b0;
  logic [            L:0] tok_valid;
  logic [            L:0] tok_commit;
  logic                   tok_crossing_reset;
  logic [           11:0] cnum_next;
  logic                   align_restart;
  logic                   pack_strobe_err;
  logic                   pack_link_err;
  logic                   pack_train;
  logic [           11:0] crossing_number;
  logic [            3:0] phase;
  logic                   phase_locked;
  logic [            7:0] orbit_count;
  logic                   ev_strobe_err;
  logic                   ev_fcmd_invalid;
  logic                   ev_off_wrap;
  logic                   ev_tag_mismatch;
  logic                   upset;

  mt_time_base dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_link_strobe     (s_link_strobe),
      .s_fast_cmd        (s_fast_cmd),
      .cfg_tag_offset    (cfg_tag_offset),
      .link_deliver      (link_deliver),
      .link_tag          (link_tag),
      .link_error        (link_error),
      .commit_fire       (commit_fire),
      .tok_valid         (tok_valid),
      .tok_commit        (tok_commit),
      .tok_crossing_reset(tok_crossing_reset),
      .cnum_next         (cnum_next),
      .align_restart     (align_restart),
      .pack_strobe_err   (pack_strobe_err),
      .pack_link_err     (pack_link_err),
      .pack_train        (pack_train),
      .crossing_number   (crossing_number),
      .phase             (phase),
      .phase_locked      (phase_locked),
      .orbit_count       (orbit_count),
      .ev_strobe_err     (ev_strobe_err),
      .ev_fcmd_invalid   (ev_fcmd_invalid),
      .ev_off_wrap       (ev_off_wrap),
      .ev_tag_mismatch   (ev_tag_mismatch),
      .upset             (upset)
  );

  always #5 clk = ~clk;

  // reference model
  typedef struct {
    longint start;
    int     cnum;
    bit     commit;
    bit     strobe_err;
    bit     link_err;
    bit     in_reset;
    bit     train;
  } token_t;

  token_t             tokens             [$];
  longint             cycle;
  int                 m_phase;
  bit                 m_locked;
  bit                 m_seen_zero;
  int                 m_others;
  int                 m_lone_phase;
  int                 m_history          [3];
  int                 m_slot_token;
  bit                 m_have_prev;
  int                 m_last_cnum;
  bit                 m_early;
  int                 m_orbit;
  int                 next_id;

  // per-cycle expectations
  bit                 exp_strobe_err;
  bit                 exp_fcmd_invalid;
  bit                 exp_off_wrap;
  bit                 exp_tag_mismatch;
  bit                 exp_crossing_reset;

  // stimulus settings
  int                 bad_tag_percent;
  int                 link_error_percent;
  logic   [LINKS-1:0] bad_once;
  bit                 bad_once_armed;
  bit                 flip_now;
  int                 flip_which;
  bit                 running;
  int                 checked;
  int                 errors;

  // observed totals, for the directed cases
  int                 seen_strobe_err;
  int                 seen_fcmd_invalid;
  int                 seen_off_wrap;
  int                 seen_tag_mismatch;
  int                 seen_flag_strobe;
  int                 seen_flag_link;
  int                 seen_train;
  int                 seen_restart;
  int                 seen_relock;
  int                 seen_cnums         [$];
  logic   [      3:0] last_phase;
  bit                 last_locked;

  function automatic int expected_tag(int n, int offset);
    return ((n - offset + CROSSINGS) % CROSSINGS) % 8;
  endfunction

  function automatic bit known_fcmd(logic [7:0] word);
    return word inside {IDLE, CROSSING_RESET, ORBIT_RESET, IN_RESET, OUT_RESET};
  endfunction

  function automatic int age(int index);
    return int'(cycle - tokens[index].start);
  endfunction

  function automatic int find_token(int position);
    foreach (tokens[i]) begin
      if (age(i) == position) return i;
    end
    return -1;
  endfunction

  task automatic model_reset();
    tokens.delete();
    m_phase = 0;
    m_locked = 0;
    m_seen_zero = 0;
    m_others = 0;
    m_lone_phase = 0;
    m_history = '{-1, -1, -1};
    m_slot_token = -1;
    m_have_prev = 0;
    m_last_cnum = 0;
    m_early = 0;
    m_orbit = 0;
    next_id = 0;
  endtask

  task automatic clear_seen();
    seen_strobe_err = 0;
    seen_fcmd_invalid = 0;
    seen_off_wrap = 0;
    seen_tag_mismatch = 0;
    seen_flag_strobe = 0;
    seen_flag_link = 0;
    seen_train = 0;
    seen_restart = 0;
    seen_relock = 0;
    seen_cnums.delete();
  endtask

  // The aligner's view at position 4: tags follow the crossing number except
  // where a case or the random run asks for a bad one.
  task automatic drive_links();
    int idx;
    idx = find_token(POS_TAG);
    if (idx < 0) begin
      link_deliver = LINKS'($urandom);
      link_tag = (LINKS * TAG_W)'({$urandom, $urandom});
      link_error = LINKS'($urandom);
      return;
    end
    link_deliver = LINKS'($urandom) | LINKS'($urandom);
    link_error   = '0;
    for (int j = 0; j < LINKS; j++) begin
      link_tag[j*TAG_W+:TAG_W] = TAG_W'(expected_tag(tokens[idx].cnum, int'(cfg_tag_offset)));
      if (bad_once_armed && bad_once[j]) link_deliver[j] = 1'b1;
      if ($urandom_range(99) < bad_tag_percent || (bad_once_armed && bad_once[j])) begin
        link_tag[j*TAG_W+:TAG_W] = link_tag[j*TAG_W+:TAG_W] + TAG_W'($urandom_range(1, 7));
      end
      if ($urandom_range(99) < link_error_percent) link_error[j] = 1'b1;
    end
    bad_once_armed = 0;
  endtask

  task automatic check_outputs();
    logic [L:0] exp_valid;
    logic [L:0] exp_commit;
    bit start_now;
    int idx;
    int expect_cnum;
    bit mismatch;
    bit bad_link;

    start_now = m_locked && m_phase == 0;
    exp_valid = '0;
    exp_commit = '0;
    exp_valid[0] = start_now;
    exp_commit[0] = start_now && commit_fire;
    foreach (tokens[i]) begin
      if (age(i) <= L) begin
        exp_valid[int'(cycle-tokens[i].start)]  = 1'b1;
        exp_commit[int'(cycle-tokens[i].start)] = tokens[i].commit;
      end
    end

    // events of this cycle
    exp_strobe_err = m_locked && (start_now ? !s_link_strobe : s_link_strobe);
    exp_crossing_reset = start_now && s_link_strobe && s_fast_cmd == CROSSING_RESET;
    exp_fcmd_invalid = start_now && s_link_strobe && !known_fcmd(s_fast_cmd);
    exp_off_wrap = exp_crossing_reset && m_have_prev && m_last_cnum != CROSSINGS - 1;
    exp_tag_mismatch = 0;
    idx = find_token(POS_TAG);
    if (idx >= 0) begin
      mismatch = 0;
      for (int j = 0; j < LINKS; j++) begin
        if (link_deliver[j] && int'(link_tag[j*TAG_W+:TAG_W]) != expected_tag(
                tokens[idx].cnum, int'(cfg_tag_offset)
            ))
          mismatch = 1;
      end
      bad_link = |link_error;
      exp_tag_mismatch = mismatch;
      tokens[idx].link_err = mismatch || bad_link;
    end

    if (tok_valid !== exp_valid) fail($sformatf("tok_valid %h, expected %h", tok_valid, exp_valid));
    if (tok_commit !== exp_commit)
      fail($sformatf("tok_commit %h, expected %h", tok_commit, exp_commit));
    if (phase !== 4'(m_phase)) fail($sformatf("phase %0d, expected %0d", phase, m_phase));
    if (phase_locked !== m_locked) fail("phase_locked");
    if (orbit_count !== 8'(m_orbit))
      fail($sformatf("orbit_count %0d, expected %0d", orbit_count, m_orbit));
    expect_cnum = m_have_prev ? (m_last_cnum + (m_early ? 2 : 1)) % CROSSINGS : 0;
    if (m_locked && cnum_next !== 12'(expect_cnum))
      fail($sformatf("cnum_next %0d, expected %0d", cnum_next, expect_cnum));
    if (ev_strobe_err !== exp_strobe_err) fail("ev_strobe_err");
    if (tok_crossing_reset !== exp_crossing_reset) fail("tok_crossing_reset");
    if (ev_fcmd_invalid !== exp_fcmd_invalid) fail("ev_fcmd_invalid");
    if (ev_off_wrap !== exp_off_wrap) fail("ev_off_wrap");
    if (ev_tag_mismatch !== exp_tag_mismatch) fail("ev_tag_mismatch");
    if (upset !== flip_now) fail($sformatf("upset %b, expected %b", upset, flip_now));

    idx = find_token(POS_RESTART);
    if (align_restart !== (idx >= 0 && tokens[idx].in_reset)) fail("align_restart");

    idx = find_token(POS_PACK);
    if (idx >= 0) begin
      if (pack_strobe_err !== tokens[idx].strobe_err)
        fail($sformatf("pack_strobe_err %b of crossing %0d", pack_strobe_err, tokens[idx].cnum));
      if (pack_link_err !== tokens[idx].link_err)
        fail($sformatf("pack_link_err %b of crossing %0d", pack_link_err, tokens[idx].cnum));
      if (pack_train !== tokens[idx].train) fail("pack_train");
    end

    // crossing number window, positions 58 to 70
    foreach (tokens[i]) begin
      if (age(i) >= POS_PACK && age(i) <= POS_PACK + CNUM_HOLD) begin
        if (crossing_number !== 12'(tokens[i].cnum))
          fail($sformatf("crossing_number %0d, expected %0d", crossing_number, tokens[i].cnum));
      end
    end
  endtask

  task automatic observe();
    seen_strobe_err += ev_strobe_err;
    seen_fcmd_invalid += ev_fcmd_invalid;
    seen_off_wrap += ev_off_wrap;
    seen_tag_mismatch += ev_tag_mismatch;
    seen_restart += align_restart;
    if (tok_valid[POS_PACK]) begin
      seen_flag_strobe += pack_strobe_err;
      seen_flag_link += pack_link_err;
      seen_train += pack_train;
      seen_cnums.push_back(int'(crossing_number));
    end
    if (last_locked && phase_locked && phase != (last_phase == 4'(SLOT - 1) ? 4'd0 : last_phase + 4'd1))
      seen_relock++;
    last_phase  = phase;
    last_locked = phase_locked;
  endtask

  task automatic model_step();
    bit strobe;
    bit relock;
    logic [7:0] word;
    token_t tok;

    strobe = s_link_strobe;
    if (!m_locked) begin
      if (strobe) begin
        m_locked = 1;
        m_phase = 1;
        m_seen_zero = 1;
        m_others = 0;
        m_history = '{-1, -1, -1};
        m_slot_token = -1;
      end else begin
        m_phase = (m_phase + 1) % SLOT;
      end
    end else begin
      relock = 0;
      if (m_phase == 0) begin
        word = strobe ? s_fast_cmd : IDLE;
        tok.start = cycle;
        if (word == CROSSING_RESET || !m_have_prev) tok.cnum = 0;
        else tok.cnum = (m_last_cnum + (m_early ? 2 : 1)) % CROSSINGS;
        if (word == ORBIT_RESET) m_orbit = 0;
        else if (tok.cnum == 0 && m_have_prev) m_orbit = (m_orbit + 1) % 256;
        m_have_prev = 1;
        m_last_cnum = tok.cnum;
        m_early = 0;
        tok.commit = commit_fire;
        tok.strobe_err = !strobe;
        tok.link_err = 0;
        tok.in_reset = word == IN_RESET;
        tok.train = word == OUT_RESET;
        tokens.push_back(tok);
        m_slot_token = tokens.size() - 1;
        m_seen_zero = strobe;
        m_others = 0;
      end else if (strobe) begin
        if (!m_seen_zero && m_others == 0 &&
            m_history[0] == m_phase && m_history[1] == m_phase && m_history[2] == m_phase) begin
          relock = 1;
        end else begin
          m_others++;
          if (m_others == 1) m_lone_phase = m_phase;
          if (m_slot_token >= 0) tokens[m_slot_token].strobe_err = 1;
        end
      end

      if (relock) begin
        foreach (tokens[i]) begin
          if (age(i) >= 1 && age(i) < POS_PACK) tokens[i].strobe_err = 1;
        end
        if (m_phase >= 7) m_early = 1;
        m_phase = 1;
        m_seen_zero = 1;
        m_others = 0;
        m_history = '{-1, -1, -1};
        m_slot_token = -1;
      end else if (m_phase == SLOT - 1) begin
        m_history[0] = m_history[1];
        m_history[1] = m_history[2];
        m_history[2] = (!m_seen_zero && m_others == 1) ? m_lone_phase : -1;
        m_phase = 0;
      end else begin
        m_phase++;
      end
    end

    // keep indices of the slot token stable while dropping old tokens
    while (tokens.size() > 0 && age(
        0
    ) > POS_PACK + CNUM_HOLD) begin
      void'(tokens.pop_front());
      if (m_slot_token >= 0) m_slot_token--;
    end
  endtask

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // One-copy flips in the voted state. Each copy is rewritten from the vote at
  // the next edge, so only upset may show it.
  `define FLIP(INST, WIDTH) \
    begin \
      bit_index = $urandom_range(WIDTH - 1); \
      case (copy) \
        0: dut.INST.copy_a_reg[bit_index] = ~dut.INST.copy_a_reg[bit_index]; \
        1: dut.INST.copy_b_reg[bit_index] = ~dut.INST.copy_b_reg[bit_index]; \
        default: dut.INST.copy_c_reg[bit_index] = ~dut.INST.copy_c_reg[bit_index]; \
      endcase \
    end

  task automatic flip(int which);
    int copy;
    int bit_index;
    copy = $urandom_range(2);
    case (which)
      0: `FLIP(u_valid, L)
      1: `FLIP(u_commit, L)
      2: `FLIP(u_strobe_err, POS_PACK - 1)
      3: `FLIP(u_link_err, POS_PACK - 4)
      4: `FLIP(u_restart, 2)
      5: `FLIP(u_train, POS_PACK)
      6: `FLIP(u_phase, 4)
      7: `FLIP(u_locked, 1)
      8: `FLIP(u_relock, 13)
      9: `FLIP(u_slot_err, 1)
      10: `FLIP(u_cnum_next, 12)
      11: `FLIP(u_orbit, 8)
      12: `FLIP(g_chain[0].u_chain, 12)
      13: `FLIP(g_chain[5].u_chain, 12)
      14: `FLIP(u_wrap, 1)
      default: `FLIP(u_first, 1)
    endcase
  endtask

  // The monitor runs every cycle out of reset. One time unit after the falling
  // edge, once the stimulus has set the strobe, it drives the aligner side and
  // any flip, then checks and steps the model well before the rising edge.
  always @(negedge clk) begin
    #1;
    if (running && rst_n) begin
      commit_fire = 1'($urandom);
      drive_links();
      flip_now = flip_which >= 0;
      if (flip_now) flip(flip_which);
      #1;
      check_outputs();
      checked++;
      observe();
      model_step();
      cycle++;
    end
  end

  // one cycle of stimulus, entered and left at the falling edge
  task automatic step(bit strobe, logic [7:0] word = IDLE, int flip_request = -1);
    s_link_strobe = strobe;
    s_fast_cmd = (strobe || word != IDLE) ? word : 8'($urandom);
    flip_which = flip_request;
    @(negedge clk);
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    s_link_strobe = 1'b0;
    flip_which = -1;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    clear_seen();
    last_locked = 0;
    last_phase = 0;
    cycle = 0;
  endtask

  // quiet cycles then one strobe, gap cycles after the previous strobe
  task automatic pulse(int gap, logic [7:0] word = IDLE);
    repeat (gap - 1) step(0);
    step(1, word);
  endtask

  task automatic train(int count, logic [7:0] word = IDLE);
    repeat (count) pulse(SLOT, word);
  endtask

  // regular strobes until every token in flight has left
  task automatic drain();
    train((L + SLOT) / SLOT + 1);
  endtask

  task automatic expect_count(string what, int seen, int expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  task automatic expect_steps(string what, int plus_two);
    int twos;
    twos = 0;
    for (int i = 1; i < seen_cnums.size(); i++) begin
      if ((seen_cnums[i] - seen_cnums[i-1] + CROSSINGS) % CROSSINGS == 2) twos++;
      else if ((seen_cnums[i] - seen_cnums[i-1] + CROSSINGS) % CROSSINGS != 1)
        fail($sformatf("%s: crossing %0d follows %0d", what, seen_cnums[i], seen_cnums[i-1]));
    end
    expect_count({what, " steps of two"}, twos, plus_two);
  endtask

  // token spacing, first crossing, fast commands carried in the line
  task automatic case_basic();
    reset_dut(4);
    repeat (7) step(0);
    pulse(1);
    train(6);
    pulse(SLOT, IN_RESET);
    pulse(SLOT, OUT_RESET);
    train(17);
    expect_count("basic strobe errors", seen_strobe_err, 0);
    expect_count("basic restarts", seen_restart, 1);
    expect_count("basic training frames", seen_train, 1);
    expect_count("basic crossings out", seen_cnums.size(), 20);
    if (seen_cnums.size() > 0) expect_count("basic first crossing", seen_cnums[0], 0);
    expect_steps("basic", 0);
    expect_count("basic relocks", seen_relock, 0);
  endtask

  // a missing strobe, one off-phase strobe, then doubled strobes that never relock
  task automatic case_strobe_errors();
    reset_dut(3);
    pulse(5);
    train(5);
    repeat (SLOT) step(0, CROSSING_RESET);
    train(3);
    pulse(5);
    pulse(SLOT - 5);
    train(3);
    repeat (10) begin
      pulse(6);
      pulse(SLOT - 6);
    end
    train(2);
    drain();
    expect_count("strobe errors", seen_strobe_err, 12);
    expect_count("flagged crossings", seen_flag_strobe, 12);
    expect_count("doubled strobe relocks", seen_relock, 0);
    expect_count("off-wrap resets", seen_off_wrap, 0);
    expect_steps("strobe errors", 0);
  endtask

  // four slots with one strobe at phase q, then numbering and flags
  task automatic case_relock(int q);
    int shift;
    int flagged;
    shift   = q < 7 ? q : q - SLOT;
    flagged = (q >= 7 || q + 4 * SLOT < POS_PACK) ? 5 : 4;
    reset_dut(5);
    pulse(3);
    train(10);
    pulse(SLOT + shift);
    train(9);
    drain();
    expect_count($sformatf("relocks at %0d", q), seen_relock, 1);
    expect_count($sformatf("strobe errors at %0d", q), seen_strobe_err, q < 7 ? 8 : 9);
    expect_count($sformatf("flagged crossings at %0d", q), seen_flag_strobe, flagged);
    expect_steps($sformatf("relock at %0d", q), q < 7 ? 0 : 1);
  endtask

  // A slot that also holds a phase-0 strobe or a second strobe breaks the run,
  // so only the last four lone strobes at phase 3 relock.
  task automatic case_relock_blocked();
    reset_dut(3);
    pulse(2);
    train(5);
    pulse(SLOT + 3);
    train(2);
    pulse(SLOT - 1);
    pulse(1);
    train(3);
    pulse(SLOT - 3);
    pulse(3);
    expect_count("blocked relocks", seen_relock, 0);
    train(3);
    expect_count("blocked relocks before the fourth slot", seen_relock, 0);
    drain();
    expect_count("relocks after four clean slots", seen_relock, 1);
    expect_count("blocked strobe errors", seen_strobe_err, 24);
    expect_steps("blocked relock", 0);
  endtask

  // crossing resets off and on the wrap, orbit counting and orbit reset
  task automatic case_counters();
    reset_dut(2);
    pulse(9);
    pulse(SLOT, CROSSING_RESET);
    expect_count("off-wrap on the first crossing", seen_off_wrap, 0);
    train(4);
    if (orbit_count !== 8'd0) fail("orbit before any wrap");
    pulse(SLOT, CROSSING_RESET);
    if (orbit_count !== 8'd1) fail("orbit after the first crossing reset");
    expect_count("off-wrap after the first reset", seen_off_wrap, 1);
    while (cnum_next != 12'(CROSSINGS - 1)) pulse(SLOT);
    train(1);
    pulse(SLOT, CROSSING_RESET);
    expect_count("off-wrap after a reset on the wrap", seen_off_wrap, 1);
    if (orbit_count !== 8'd2) fail("orbit after the reset on the wrap");
    while (cnum_next != 12'(CROSSINGS - 1)) pulse(SLOT);
    train(2);
    if (orbit_count !== 8'd3) fail("orbit after the natural wrap");
    pulse(SLOT, ORBIT_RESET);
    if (orbit_count !== 8'd0) fail("orbit after orbit reset");
    train(3);
    if (orbit_count !== 8'd0) fail("orbit after orbit reset and three crossings");
    drain();
    expect_count("counter strobe errors", seen_strobe_err, 0);
    expect_count("counter relocks", seen_relock, 0);
  endtask

  // invalid words are counted and otherwise ignored
  task automatic case_invalid_words();
    reset_dut(3);
    pulse(4);
    train(3);
    pulse(SLOT, 8'h01);
    pulse(SLOT, 8'h0E);
    pulse(SLOT, 8'hFF);
    pulse(SLOT, 8'h3C);
    train(2);
    repeat (SLOT) step(0, 8'h55);
    train(3);
    drain();
    expect_count("invalid words", seen_fcmd_invalid, 4);
    expect_count("invalid word resets", seen_off_wrap, 0);
    expect_steps("invalid words", 0);
  endtask

  // tags checked against the crossing number minus the offset
  task automatic case_tags();
    reset_dut(3);
    cfg_tag_offset = 4'd5;
    pulse(6);
    train(8);
    bad_once = 12'h013;
    bad_once_armed = 1;
    train(3);
    link_error_percent = 100;
    train(1);
    link_error_percent = 0;
    cfg_tag_offset = 4'd12;
    pulse(SLOT, CROSSING_RESET);
    train(16);
    drain();
    cfg_tag_offset = 4'd0;
    expect_count("tag mismatches", seen_tag_mismatch, 1);
    expect_count("link error flags", seen_flag_link, 2);
  endtask

  // single flips in one copy of every voted register, across a busy line
  task automatic case_flips();
    reset_dut(3);
    pulse(2);
    train(4);
    for (int which = 0; which < 16; which++) begin
      repeat (3) step(0, IDLE, which);
      repeat (9) step(0);
      step(1, which % 2 == 1 ? IN_RESET : OUT_RESET, which);
    end
    drain();
  endtask

  // long random run: jitter, dropped and extra strobes, phase moves and flips
  task automatic case_random();
    int gap;
    int roll;
    logic [7:0] word;
    reset_dut(6);
    bad_tag_percent = 3;
    link_error_percent = 1;
    repeat ($urandom_range(30)) step(0);
    for (int n = 0; n < 4000; n++) begin
      roll = $urandom_range(999);
      if (roll < 20) gap = 2 * SLOT;
      else if (roll < 40) gap = $urandom_range(1, SLOT - 1);
      else if (roll < 55) gap = SLOT + $urandom_range(1, SLOT - 1);
      else gap = SLOT;
      roll = $urandom_range(99);
      if (roll < 80) word = IDLE;
      else if (roll < 84) word = CROSSING_RESET;
      else if (roll < 88) word = ORBIT_RESET;
      else if (roll < 92) word = IN_RESET;
      else if (roll < 96) word = OUT_RESET;
      else word = 8'($urandom);
      if ($urandom_range(199) == 0) cfg_tag_offset = 4'($urandom);
      repeat (gap - 1) step(0, IDLE, $urandom_range(29) == 0 ? int'($urandom_range(15)) : -1);
      step(1, word);
      if (n == 2500) begin
        reset_dut($urandom_range(1, 4));
      end
    end
    drain();
    bad_tag_percent = 0;
    link_error_percent = 0;
  endtask

  initial begin
    errors = 0;
    bad_tag_percent = 0;
    link_error_percent = 0;
    bad_once = '0;
    bad_once_armed = 0;
    flip_now = 0;
    flip_which = -1;
    cycle = 0;
    running = 1;
    checked = 0;
    model_reset();
    clear_seen();
    @(negedge clk);
    case_basic();
    case_strobe_errors();
    case_relock(1);
    case_relock(12);
    case_relock(5);
    case_relock(6);
    case_relock(8);
    case_relock_blocked();
    case_counters();
    case_invalid_words();
    case_tags();
    case_flips();
    case_random();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checked < 100000) $fatal(1, "only %0d cycles checked", checked);
    $display("%0d cycles checked", checked);
    $display("PASS tb_mt_time_base");
    $finish;
  end

endmodule
