`include "mt_defs.vh"

// Unit testbench of the link aligner
module tb_mt_link_aligner;

  import mt_lock_rule_pkg::*;

  localparam int LINKS = `MT_IN_LINKS;
  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int OFFSETS = `MT_OFFSETS;
  localparam int CODE_W = `MT_CODE_W;
  localparam int CELLS_W = `MT_CELLS_PER_LINK * `MT_CODE_W;
  localparam int TAG_W = `MT_TAG_W;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int NEVER = 1 << 30;
  localparam int RANDOM_CROSSINGS = 3000;
  localparam int LOG_CROSSINGS = 1024;

  typedef struct {
    logic [LINKS*CELLS_W-1:0] cells;
    logic [LINKS-1:0]         deliver;
    logic [LINKS-1:0]         error;
    logic [LINKS*TAG_W-1:0]   tag;
    logic [LINKS-1:0]         locked;
  } result_t;

  // Design under test
  logic                        clk;
  logic                        rst_n;
  logic [        LINKS*32-1:0] s_link_data;
  logic                        s_link_strobe;
  logic [                 L:0] tok_valid;
  logic                        align_restart;
  logic [           LINKS-1:0] cfg_link_enable;
  logic [       `MT_RUN_W-1:0] cfg_lock_n;
  logic [      `MT_LOSS_W-1:0] cfg_loss_n;
  wire  [`MT_CELLS*CODE_W-1:0] cell_code;
  wire  [           LINKS-1:0] link_deliver;
  wire  [           LINKS-1:0] link_error;
  wire  [     LINKS*TAG_W-1:0] link_tag;
  wire  [           LINKS-1:0] link_locked;
  wire                         upset;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  mt_link_aligner u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_link_data    (s_link_data),
      .s_link_strobe  (s_link_strobe),
      .tok_valid      (tok_valid),
      .align_restart  (align_restart),
      .cfg_pattern_source('0),
      .cfg_pattern_slip('0),
      .gen_word('0),
      .gen_fail_high('0),
      .gen_fail_low('0),
      .gen_parity_fail('0),
      .gen_predict_fail('0),
      .pattern_restart_link('0),
      .cfg_link_enable(cfg_link_enable),
      .cfg_lock_n     (cfg_lock_n),
      .cfg_loss_n     (cfg_loss_n),
      .cell_code      (cell_code),
      .link_deliver   (link_deliver),
      .link_error     (link_error),
      .link_tag       (link_tag),
      .link_locked    (link_locked),
      .captured_word(),
      .captured_valid(),
      .captured_parity_fail(),
      .captured_predict_fail(),
      .upset          (upset)
  );

  // Stimulus generator
  // Our own generator keeps the stimulus the same in every simulator.
  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return rand_below(1000) < per_mille;
  endfunction

  // Link streams, in aligned words, one crossing ahead of the words sent
  int               crossing_index;
  int               front_end_cnum;
  logic [     31:0] aligned_now      [LINKS];
  logic [     31:0] aligned_ahead    [LINKS];
  int               stream_offset    [LINKS];
  int               dead_from        [LINKS];
  int               dead_until       [LINKS];
  int               corrupt_rate;
  int               jump_rate;
  int               garbage_rate;
  int               offset_move_rate;
  int               stray_rate;
  bit               steady_on;
  logic [     31:0] steady_word;
  int               copy_from        [LINKS];
  int               copy_until       [LINKS];
  int               copy_break;
  int               header_from      [LINKS];
  int               header_error_at  [LINKS];
  int               copy_miss_at     [LINKS];
  bit               payload_fixed;

  // Settings of the next crossing
  bit               next_strobe;
  bit               next_restart;
  logic [LINKS-1:0] next_enable;
  int               next_lock_n;
  int               next_loss_n;

  function automatic logic [31:0] make_aligned(int link, int index);
    logic [31:0] word;
    if (index >= dead_from[link] && index < dead_until[link]) begin
      return 32'h0;
    end
    word = {1'b1, 3'(front_end_cnum), 28'(rand32())};
    if (chance(corrupt_rate)) begin
      word[31] = 1'b0;
    end
    if (chance(corrupt_rate)) begin
      word[30:28] = word[30:28] + 3'(1 + rand_below(7));
    end
    if (index < header_from[link] || index == header_error_at[link]) begin
      word[31] = 1'b0;
    end
    // Cell 4j's code 0x40 | tag << 3 | m copies the header four bits lower.
    // Its tag plus 2 on the break follows neither its neighbours nor wraps.
    // The code before the copy holds the tag without the marker, so the
    // copy's run starts exactly on copy_from, and from copy_until on the
    // marker is gone for good.
    if (index >= copy_from[link] && index < copy_until[link]) begin
      word[27:24] = {1'b1, word[30:28] + (index == copy_break ? 3'd2 : 3'd0)};
    end else if (index == copy_from[link] - 1) begin
      word[27:24] = {1'b0, word[30:28]};
    end else if (index >= copy_until[link]) begin
      word[27] = 1'b0;
    end
    if (index == copy_miss_at[link]) begin
      word[27] = 1'b0;
    end
    // With bits 2:0 clear no window that overlaps the header or the copy
    // takes its marker from the payload, so only the header and the copy
    // follow. Offset k - 1 still qualifies where the copy's marker has just
    // gone on a crossing with tag 4.
    if (payload_fixed) begin
      word[23:0] = {4'(link), 20'hA_5C38};
    end
    return word;
  endfunction

  // Reference model
  localparam int RUN_MAX = 7;

  logic [31:0] ref_cur              [  LINKS];
  logic [31:0] ref_prev             [  LINKS];
  logic [31:0] ref_prev2            [  LINKS];
  logic [ 2:0] ref_valid            [  LINKS];
  bit          ref_locked           [  LINKS];
  int          ref_offset           [  LINKS];
  int          ref_loss             [  LINKS];
  int          ref_quiet            [  LINKS];
  int          ref_quiet_by         [  LINKS];
  int          ref_run              [  LINKS] [OFFSETS];
  bit          ref_after_restart    [  LINKS];
  // offsets that qualified and counted crossings, for the directed cases
  logic [OFFSETS-1:0] qualified_log [LINKS][LOG_CROSSINGS];
  bit          counted_log          [LOG_CROSSINGS];

  int          locks_at_offset      [OFFSETS];
  int          lock_count;
  int          drop_count;
  int          follower_drop_count;
  int          deliver_count;
  int          locked_fail_count;
  int          restart_relock_count;

  function automatic logic [31:0] window_of(logic [31:0] older, logic [31:0] newer, int offset);
    logic [63:0] joined;
    joined = {older, newer};
    return joined[offset+:32];
  endfunction

  function automatic bit tag_follows(logic [2:0] tag, logic [2:0] earlier);
    return (tag == 3'(earlier + 3'd1)) || (tag == 3'd0 && earlier == 3'd3);
  endfunction

  function automatic logic [CELLS_W-1:0] codes_of(logic [31:0] word);
    return {word[6:0], word[13:7], word[20:14], word[27:21]};
  endfunction

  function automatic void ref_reset();
    for (int link = 0; link < LINKS; link++) begin
      ref_cur[link]    = '0;
      ref_prev[link]   = '0;
      ref_prev2[link]  = '0;
      ref_valid[link]  = '0;
      ref_locked[link] = 1'b0;
      ref_offset[link] = 0;
      ref_loss[link]   = 0;
      ref_quiet[link]  = 0;
      ref_quiet_by[link] = -1;
      ref_after_restart[link] = 1'b0;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        ref_run[link][offset] = 0;
      end
    end
  endfunction

  function automatic result_t ref_crossing(logic [31:0] words[LINKS], bit strobe, bit restart,
                                           logic [LINKS-1:0] enable, int lock_n, int loss_n);
    result_t result;
    result = '{default: '0};
    for (int link = 0; link < LINKS; link++) begin
      bit          qualifies  [OFFSETS];
      bit          counted;
      bit          header_ok;
      logic [31:0] word;

      ref_prev2[link] = ref_prev[link];
      ref_prev[link]  = ref_cur[link];
      ref_cur[link]   = words[link];
      ref_valid[link] = {ref_valid[link][1:0], strobe};
      counted = ref_valid[link] == 3'b111;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        logic [31:0] now;
        logic [31:0] earlier;
        bit          words_valid;
        now = window_of(ref_prev[link], ref_cur[link], offset);
        earlier = window_of(ref_prev2[link], ref_prev[link], offset);
        // Offset 0 reads cur and prev, every other offset cur, prev and prev2.
        words_valid = offset == 0 ? ref_valid[link][1:0] == 2'b11 : ref_valid[link] == 3'b111;
        qualifies[offset] = words_valid && now[31] && tag_follows(now[30:28], earlier[30:28]);
        if (crossing_index < LOG_CROSSINGS) begin
          qualified_log[link][crossing_index][offset] = qualifies[offset];
        end
      end
      if (crossing_index < LOG_CROSSINGS) begin
        counted_log[crossing_index] = counted;
      end

      if (restart) begin
        ref_after_restart[link] = ref_locked[link];
        ref_locked[link] = 1'b0;
        ref_quiet[link]  = 0;
        for (int offset = 0; offset < OFFSETS; offset++) begin
          ref_run[link][offset] = 0;
        end
      end

      // Runs count on every crossing, locked or not
      for (int offset = 0; offset < OFFSETS; offset++) begin
        if (counted && qualifies[offset]) begin
          ref_run[link][offset] = (ref_run[link][offset] == RUN_MAX) ? RUN_MAX :
              ref_run[link][offset] + 1;
        end else begin
          ref_run[link][offset] = 0;
        end
      end

      if (!ref_locked[link]) begin
        int leader;
        leader = search_step(ref_quiet[link], ref_quiet_by[link], ref_run[link], counted, lock_n);
        if (leader >= 0) begin
          ref_locked[link] = 1'b1;
          ref_offset[link] = leader;
          ref_loss[link]   = 0;
          lock_count++;
          locks_at_offset[leader]++;
          if (ref_after_restart[link]) begin
            restart_relock_count++;
          end
          ref_after_restart[link] = 1'b0;
        end
      end else begin
        bit lost;
        bit follower;
        lost = 1'b0;
        follower = 1'b0;
        if (qualifies[ref_offset[link]]) begin
          ref_loss[link] = 0;
        end else begin
          ref_loss[link]++;
          lost = ref_loss[link] >= loss_n;
        end
        for (int offset = 0; offset < OFFSETS; offset++) begin
          if (offset != ref_offset[link] && ref_run[link][offset] == RUN_MAX) begin
            follower = 1'b1;
          end
        end
        if (lost || follower) begin
          ref_locked[link] = 1'b0;
          ref_loss[link]   = 0;
          for (int offset = 0; offset < OFFSETS; offset++) begin
            ref_run[link][offset] = 0;
          end
          drop_count++;
          if (follower) begin
            follower_drop_count++;
          end
        end
      end

      header_ok = ref_locked[link] && qualifies[ref_offset[link]];
      word = window_of(ref_prev[link], ref_cur[link], ref_offset[link]);
      result.locked[link] = ref_locked[link];
      result.deliver[link] = enable[link] && header_ok;
      result.error[link] = enable[link] && !result.deliver[link];
      result.tag[link*TAG_W+:TAG_W] = word[30:28];
      if (result.deliver[link]) begin
        result.cells[link*CELLS_W+:CELLS_W] = codes_of(word);
        deliver_count++;
      end
      if (ref_locked[link] && enable[link] && !header_ok) begin
        locked_fail_count++;
      end
    end
    return result;
  endfunction

  // Output checks
  result_t        expected;
  logic    [31:0] sent      [LINKS];
  logic    [31:0] sent_next [LINKS];
  int             errors;

  function automatic void compare(string where);
    for (int link = 0; link < LINKS; link++) begin
      if (link_deliver[link] !== expected.deliver[link] ||
          link_error[link] !== expected.error[link] ||
          cell_code[link*CELLS_W+:CELLS_W] !== expected.cells[link*CELLS_W+:CELLS_W] ||
          (expected.deliver[link] &&
           link_tag[link*TAG_W+:TAG_W] !== expected.tag[link*TAG_W+:TAG_W])) begin
        $error(
            "%s crossing %0d link %0d: deliver %b error %b tag %0d cells %h, expected %b %b %0d %h",
            where, crossing_index, link, link_deliver[link], link_error[link],
            link_tag[link*TAG_W+:TAG_W], cell_code[link*CELLS_W+:CELLS_W], expected.deliver[link],
            expected.error[link], expected.tag[link*TAG_W+:TAG_W],
            expected.cells[link*CELLS_W+:CELLS_W]);
        errors++;
      end
    end
  endfunction

  logic [LINKS-1:0] expected_locked;

  function automatic void compare_locked(string where);
    if (link_locked !== expected_locked) begin
      $error("%s crossing %0d: link_locked %b, expected %b", where, crossing_index, link_locked,
             expected_locked);
      errors++;
    end
  endfunction

  // Rule replay over the logged crossings
  // A search whose runs start on crossing start is replayed from the offsets
  // that qualified, up to the last crossing run.
  function automatic int log_run(int link, int offset, int crossing, int start);
    int run;
    run = 0;
    for (int back = crossing; back >= start && run < RUN_MAX; back--) begin
      if (!(counted_log[back] && qualified_log[link][back][offset] === 1'b1)) begin
        break;
      end
      run++;
    end
    return run;
  endfunction

  function automatic void log_runs(int link, int crossing, int start, output int run[OFFSETS]);
    for (int offset = 0; offset < OFFSETS; offset++) begin
      run[offset] = log_run(link, offset, crossing, start);
    end
  endfunction

  function automatic int replay_lock(int link, int start, int lock_n, output int leader);
    int quiet;
    int quiet_by;
    quiet = 0;
    quiet_by = -1;
    for (int crossing = start; crossing < crossing_index; crossing++) begin
      int run[OFFSETS];
      log_runs(link, crossing, start, run);
      leader = search_step(quiet, quiet_by, run, counted_log[crossing], lock_n);
      if (leader >= 0) begin
        return crossing;
      end
    end
    leader = -1;
    return NEVER;
  endfunction

  // Offset that leads a logged crossing, or -1 when it is not quiet
  function automatic int log_leader(int link, int crossing, int start);
    int run[OFFSETS];
    log_runs(link, crossing, start, run);
    return quiet_leader(run);
  endfunction

  // Lock crossing of a search that must lock to offset, or NEVER while it
  // has not locked
  function automatic int spec_lock_crossing(int link, int start, int lock_n, int offset);
    int crossing;
    int leader;
    crossing = replay_lock(link, start, lock_n, leader);
    if (crossing != NEVER && leader != offset) begin
      $error("link %0d: the search from crossing %0d locks to offset %0d on crossing %0d, not %0d",
             link, start, leader, crossing, offset);
      errors++;
    end
    return crossing;
  endfunction

  // Crossing after lock_at on which a lock at offset is dropped: LOSS_N
  // failures of its header, or the run of another offset reaching 7
  function automatic int spec_drop_crossing(int link, int start, int lock_at, int offset,
                                            int loss_n);
    int loss;
    loss = 0;
    for (int crossing = lock_at + 1; crossing < crossing_index; crossing++) begin
      if (qualified_log[link][crossing][offset] === 1'b1) begin
        loss = 0;
      end else begin
        loss++;
      end
      if (loss >= loss_n) begin
        return crossing;
      end
      for (int other = 0; other < OFFSETS; other++) begin
        if (other != offset && log_run(link, other, crossing, start) == RUN_MAX) begin
          return crossing;
        end
      end
    end
    return NEVER;
  endfunction

  // A search from first must lock by the bound when no other offset
  // qualifies on first, nor on two crossings in a row up to last
  function automatic bit bound_applies(int link, int first, int last, int offset);
    for (int other = 0; other < OFFSETS; other++) begin
      if (other != offset) begin
        if (qualified_log[link][first][other] === 1'b1) begin
          return 1'b0;
        end
        for (int crossing = first + 1; crossing <= last; crossing++) begin
          if (qualified_log[link][crossing-1][other] === 1'b1 &&
              qualified_log[link][crossing][other] === 1'b1) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // One token, from position 0 to the next token's start
  task automatic run_crossing(int gap = SLOT);
    logic    [31:0] words  [LINKS];
    logic    [31:0] taken  [LINKS];
    result_t        result;

    if (chance(jump_rate)) begin
      front_end_cnum = rand_below(CROSSINGS);
    end else begin
      front_end_cnum = (front_end_cnum + 1) % CROSSINGS;
    end
    for (int link = 0; link < LINKS; link++) begin
      if (chance(offset_move_rate)) begin
        stream_offset[link] = rand_below(OFFSETS);
      end
      aligned_ahead[link] = make_aligned(link, crossing_index + 1);
      words[link] = 32'({aligned_now[link], aligned_ahead[link]} >> (32 - stream_offset[link]));
      if (chance(garbage_rate)) begin
        words[link] = rand32();
      end
      if (steady_on) begin
        words[link] = steady_word;
      end
      taken[link] = next_strobe ? words[link] : 32'h0;
    end
    result = ref_crossing(taken, next_strobe, next_restart, next_enable, next_lock_n, next_loss_n);

    for (int cycle = 0; cycle < gap; cycle++) begin
      @(negedge clk);
      tok_valid = {tok_valid[L-1:0], cycle == 0};
      align_restart = 1'b0;
      if (cycle == 0) begin
        s_link_strobe = next_strobe;
        for (int link = 0; link < LINKS; link++) begin
          s_link_data[link*32+:32] = words[link];
        end
      end else begin
        s_link_strobe = chance(stray_rate);
        for (int link = 0; link < LINKS; link++) begin
          s_link_data[link*32+:32] = rand32();
        end
      end
      if (cycle == 2) begin
        align_restart   = next_restart;
        cfg_link_enable = next_enable;
        cfg_lock_n      = 3'(next_lock_n);
        cfg_loss_n      = 3'(next_loss_n);
      end
      if (cycle == 3) begin
        expected_locked = result.locked;
      end
      if (cycle == 4) begin
        expected = result;
        for (int link = 0; link < LINKS; link++) begin
          sent[link] = aligned_now[link];
          sent_next[link] = aligned_ahead[link];
        end
      end
      compare("output");
      compare_locked("lock");
      if (upset !== 1'b0) begin
        $error("crossing %0d: upset without a flipped copy", crossing_index);
        errors++;
      end
    end

    for (int link = 0; link < LINKS; link++) begin
      aligned_now[link] = aligned_ahead[link];
    end
    crossing_index++;
    next_strobe  = 1'b1;
    next_restart = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    tok_valid = '0;
    align_restart = 1'b0;
    s_link_strobe = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ref_reset();
    expected = '{default: '0};
    expected_locked = '0;
    compare("reset");
    compare_locked("reset");
  endtask

  task automatic expect_bit(bit actual, bit wanted, string what, int link);
    if (actual !== wanted) begin
      $error("crossing %0d link %0d: %s is %b, expected %b", crossing_index - 1, link, what,
             actual, wanted);
      errors++;
    end
  endtask

  // Directed cases and the random run
  localparam int DEAD_LINK = 11;
  localparam int DISABLED_LINK = 10;
  localparam int DEAD_START = 12;
  localparam int RESTART_AT = 30;
  localparam int MISSING_AT = 40;

  localparam int COPY_BREAK_AFTER = 20;
  localparam int COPY_LEAD_IN = 4;
  localparam int LOCK_WAIT = 40;
  localparam int COPY_FOLLOWS = 16;
  localparam int HEADERS_WITH_COPY = 12;
  localparam int AFTER_COPY = 16;
  localparam int DEEP_MISS = 9;
  localparam int MISS_TO_END = 6;

  // A locked link delivers the codes and tag of word, an unlocked one gives
  // zero codes and, when enabled, the flag
  task automatic expect_link(int link, bit locked, logic [31:0] word, string what);
    bit                 enabled;
    logic [CELLS_W-1:0] cells;
    enabled = next_enable[link];
    cells   = locked && enabled ? codes_of(word) : '0;
    expect_bit(link_locked[link], locked, {what, ", lock"}, link);
    expect_bit(link_deliver[link], locked && enabled, {what, ", delivery"}, link);
    expect_bit(link_error[link], enabled && !locked, {what, ", flag"}, link);
    if (cell_code[link*CELLS_W+:CELLS_W] !== cells ||
        (locked && enabled && link_tag[link*TAG_W+:TAG_W] !== word[30:28])) begin
      $error("crossing %0d link %0d: %s, cells %h tag %0d, expected cells %h tag %0d",
             crossing_index - 1, link, what, cell_code[link*CELLS_W+:CELLS_W],
             link_tag[link*TAG_W+:TAG_W], cells, word[30:28]);
      errors++;
    end
  endtask

  function automatic int lock_bound(int lock_n);
    return (lock_n > QUIET_LOCK ? lock_n : QUIET_LOCK) - 1;
  endfunction

  function automatic int copy_offset(int link);
    return stream_offset[link] >= 4 ? stream_offset[link] - 4 : stream_offset[link] + 28;
  endfunction

  function automatic void clear_copies();
    for (int link = 0; link < LINKS; link++) begin
      copy_from[link] = NEVER;
      copy_until[link] = NEVER;
      header_from[link] = 0;
      header_error_at[link] = NEVER;
      copy_miss_at[link] = NEVER;
    end
    copy_break = NEVER;
  endfunction

  int first_lock  [LINKS];
  int lock_at     [LINKS];
  int drop_at     [LINKS];

  // Crossings of a search from start until every link has locked, to its
  // header or to the copy of it. A link locked to the copy delivers the word
  // four bits below the header, which ends in the next word's header bits.
  task automatic wait_for_locks(int start, bit to_copy);
    bit all_locked;
    for (int link = 0; link < LINKS; link++) begin
      lock_at[link] = NEVER;
    end
    all_locked = 1'b0;
    while (!all_locked && crossing_index < start + LOCK_WAIT) begin
      run_crossing();
      all_locked = 1'b1;
      for (int link = 0; link < LINKS; link++) begin
        if (lock_at[link] == NEVER) begin
          lock_at[link] = spec_lock_crossing(link, start, next_lock_n,
                                             to_copy ? copy_offset(link) : stream_offset[link]);
        end
        expect_link(link, crossing_index - 1 >= lock_at[link],
                    to_copy ? window_of(sent[link], sent_next[link], 28) : sent[link],
                    to_copy ? "copy without headers" : "clean link");
        all_locked &= lock_at[link] != NEVER;
      end
    end
    if (!all_locked) begin
      $error("crossing %0d: links %b still unlocked", crossing_index - 1, ~link_locked);
      errors++;
    end
  endtask

  // Once the copy has ended, the header locks on the crossing the rule gives
  // for a search from search_from, and must have locked by the last crossing
  task automatic expect_relock(int link, int search_from, bit last);
    int lock_crossing;
    lock_crossing = spec_lock_crossing(link, search_from, next_lock_n, stream_offset[link]);
    expect_link(link, crossing_index - 1 >= lock_crossing, sent[link],
                "header after the copy ends");
    if (last && lock_crossing == NEVER) begin
      $error("link %0d: no lock after the copy ends on %0d", link, copy_until[link]);
      errors++;
    end
  endtask

  int relock_at;
  int copy_start;
  int search_start;
  int case_end;
  int late_first_locks = 0;
  int bound_locks = 0;
  int earliest_relocks = 0;
  int broken_copy_locks = 0;
  int dying_link;
  int offsets_used[LINKS] = '{0, 31, 1, 7, 13, 16, 22, 30, 5, 9, 3, 27};
  int high_offsets[LINKS] = '{4, 31, 5, 7, 13, 16, 22, 30, 8, 9, 19, 27};

  initial begin
    errors = 0;
    rst_n = 1'b0;
    tok_valid = '0;
    align_restart = 1'b0;
    s_link_strobe = 1'b0;
    s_link_data = '0;
    cfg_link_enable = '1;
    cfg_lock_n = 3'd3;
    cfg_loss_n = 3'd4;
    crossing_index = 0;
    front_end_cnum = CROSSINGS - 6;
    corrupt_rate = 0;
    jump_rate = 0;
    garbage_rate = 0;
    offset_move_rate = 0;
    stray_rate = 0;
    steady_on = 1'b0;
    steady_word = '0;
    payload_fixed = 1'b0;
    clear_copies();
    next_strobe = 1'b1;
    next_restart = 1'b0;
    next_enable = '1;
    next_enable[DISABLED_LINK] = 1'b0;
    next_lock_n = 3;
    next_loss_n = 4;
    for (int offset = 0; offset < OFFSETS; offset++) begin
      locks_at_offset[offset] = 0;
    end
    lock_count = 0;
    drop_count = 0;
    follower_drop_count = 0;
    deliver_count = 0;
    locked_fail_count = 0;
    restart_relock_count = 0;
    for (int link = 0; link < LINKS; link++) begin
      stream_offset[link] = offsets_used[link];
      dead_from[link] = NEVER;
      dead_until[link] = NEVER;
      first_lock[link] = -1;
    end
    dead_from[DEAD_LINK]  = DEAD_START;
    dead_until[DEAD_LINK] = DEAD_START + 8;
    apply_reset();
    for (int link = 0; link < LINKS; link++) begin
      aligned_now[link] = make_aligned(link, 0);
    end

    // Lock from clean words, and a link that goes dead
    for (int index = 0; index < RESTART_AT; index++) begin
      run_crossing();
      for (int link = 0; link < LINKS; link++) begin
        if (first_lock[link] < 0 && link_locked[link]) begin
          first_lock[link] = index;
        end
        if (link != DEAD_LINK && first_lock[link] >= 0) begin
          expect_bit(link_locked[link], 1'b1, "lock of a clean link", link);
          if (link != DISABLED_LINK) begin
            expect_bit(link_deliver[link], 1'b1, "delivery of a clean link", link);
            if (cell_code[link*CELLS_W+:CELLS_W] !== codes_of(sent[link]) ||
                link_tag[link*TAG_W+:TAG_W] !== sent[link][30:28]) begin
              $error("crossing %0d link %0d: cells %h tag %0d, sent word %h", index, link,
                     cell_code[link*CELLS_W+:CELLS_W], link_tag[link*TAG_W+:TAG_W], sent[link]);
              errors++;
            end
          end
        end
        if (link == DISABLED_LINK) begin
          expect_bit(link_deliver[link], 1'b0, "delivery of the disabled link", link);
          expect_bit(link_error[link], 1'b0, "error of the disabled link", link);
        end
        if (link == DEAD_LINK && index >= DEAD_START && index < DEAD_START + 8) begin
          expect_bit(link_deliver[link], 1'b0, "delivery of the dead link", link);
          expect_bit(link_error[link], 1'b1, "error of the dead link", link);
          expect_bit(link_locked[link], index < DEAD_START + next_loss_n - 1,
                     "lock of the dead link", link);
        end
      end
    end
    // The words are valid from crossing 0, so the search counts from 2.
    for (int link = 0; link < LINKS; link++) begin
      relock_at = spec_lock_crossing(link, 2, next_lock_n, stream_offset[link]);
      if (first_lock[link] != relock_at) begin
        $error("link %0d locked at crossing %0d, expected %0d", link, first_lock[link], relock_at);
        errors++;
      end
      if (bound_applies(link, 2, 2 + lock_bound(next_lock_n), stream_offset[link])) begin
        bound_locks++;
        if (first_lock[link] > 2 + lock_bound(next_lock_n)) begin
          $error("link %0d locked at crossing %0d, after the bound %0d", link, first_lock[link],
                 2 + lock_bound(next_lock_n));
          errors++;
        end
      end
      if (first_lock[link] > 2 + lock_bound(next_lock_n)) begin
        late_first_locks++;
      end
    end
    if (!link_locked[DEAD_LINK]) begin
      $error("dead link did not relock after its words came back");
      errors++;
    end

    // Input link reset: this crossing is the first of the new search
    next_restart = 1'b1;
    while (crossing_index < MISSING_AT) begin
      run_crossing();
      for (int link = 0; link < LINKS; link++) begin
        relock_at = spec_lock_crossing(link, RESTART_AT, next_lock_n, stream_offset[link]);
        expect_bit(link_locked[link], crossing_index - 1 >= relock_at, "lock after a restart", link);
        expect_bit(link_error[link], link != DISABLED_LINK && crossing_index - 1 < relock_at,
                   "error after a restart", link);
        if (crossing_index - 1 == RESTART_AT + lock_bound(next_lock_n) &&
            bound_applies(link, RESTART_AT, crossing_index - 1, stream_offset[link])) begin
          bound_locks++;
          expect_bit(link_locked[link], 1'b1, "lock within the bound after a restart", link);
        end
      end
    end

    // A crossing without a strobe fails every header
    next_strobe = 1'b0;
    run_crossing();
    for (int link = 0; link < LINKS; link++) begin
      expect_bit(link_locked[link], 1'b1, "lock on a missing strobe", link);
      expect_bit(link_error[link], link != DISABLED_LINK, "error on a missing strobe", link);
    end

    // Its invalid word fails offset 0 once more and offsets 1 to 31 twice more.
    // Link 0 is locked at offset 0, every other link at a higher one.
    for (int after = 1; after <= 3; after++) begin
      run_crossing();
      for (int link = 0; link < LINKS; link++) begin
        expect_bit(link_locked[link], 1'b1, "lock after a missing strobe", link);
        expect_bit(link_error[link], link != DISABLED_LINK && after < (link == 0 ? 2 : 3),
                   "error after a missing strobe", link);
      end
    end
    repeat (3) run_crossing();

    // A flipped copy of the lock state is reported and voted away
    // Writes into the register copies make the Verilator build very slow, so
    // we leave this case to the other simulator.
`ifndef VERILATOR
    u_dut.g_link[3].u_lock.u_lock_flag.copy_b_reg = ~u_dut.g_link[3].u_lock.u_lock_flag.copy_b_reg;
    #0;
    expect_bit(upset, 1'b1, "upset for a flipped lock flag", 3);
    run_crossing();
    expect_bit(link_locked[3], 1'b1, "lock after a flipped copy", 3);
    u_dut.g_link[5].u_lock.u_run_counts.copy_c_reg[40] = 1'b1;
    #0;
    expect_bit(upset, 1'b1, "upset for a flipped run counter", 5);
    run_crossing();
`endif

    // A restart with LOCK_N of 1 still waits for three quiet crossings, so no
    // link relocks on the restart crossing or the one after it
    next_lock_n = 1;
    run_crossing();
    next_restart = 1'b1;
    search_start = crossing_index;
    repeat (6) begin
      run_crossing();
      for (int link = 0; link < LINKS; link++) begin
        relock_at = spec_lock_crossing(link, search_start, 1, stream_offset[link]);
        expect_bit(link_locked[link], crossing_index - 1 >= relock_at,
                   "lock through a restart with LOCK_N 1", link);
        expect_bit(link_error[link], link != DISABLED_LINK && crossing_index - 1 < relock_at,
                   "error through a restart with LOCK_N 1", link);
        if (crossing_index - 1 < search_start + 2) begin
          expect_bit(link_locked[link], 1'b0, "lock within two crossings of a restart", link);
        end
        if (relock_at == search_start + 2 && crossing_index - 1 == relock_at) begin
          earliest_relocks++;
        end
      end
    end

    // A steady word with its marker set and tag 1 never locks, even at LOCK_N
    // 1 right after reset or around a missing strobe
    apply_reset();
    steady_on   = 1'b1;
    steady_word = {1'b1, 3'd1, 28'h0A5_5A5A};
    for (int index = 0; index < 8; index++) begin
      next_strobe = index != 4;
      run_crossing();
      for (int link = 0; link < LINKS; link++) begin
        expect_bit(link_locked[link], 1'b0, "lock on a steady word", link);
        expect_bit(link_deliver[link], 1'b0, "delivery of a steady word", link);
      end
    end
    steady_on = 1'b0;

    // Every link carries a copy of its header in cell 4j's code, four bits
    // below the boundary, or at offset 28 + k one crossing late for a
    // boundary k below 4. The stream runs on through the reset, so the copy
    // qualifies from the first counted crossing just as the header does and
    // no crossing is quiet. The copy's tag breaks once and the copy fails on
    // two crossings, which with the one after them are the only quiet ones.
    // The header locks there unless a payload offset qualifies twice in a row
    // among them, and the copy, which follows again from the third, drops the
    // lock when its run reaches 7. From then on both follow and no link locks.
    for (int round = 0; round < 3; round++) begin
      next_lock_n = round == 0 ? 1 : round == 1 ? 3 : 7;
      apply_reset();
      $display("crossing %0d: header copy broken once, LOCK_N %0d", crossing_index, next_lock_n);
      copy_start = crossing_index;
      copy_break = copy_start + COPY_BREAK_AFTER;
      for (int link = 0; link < LINKS; link++) begin
        copy_from[link] = copy_start;
        aligned_now[link] = make_aligned(link, crossing_index);
      end
      while (crossing_index < copy_break + 16) begin
        run_crossing();
        for (int link = 0; link < LINKS; link++) begin
          int now;
          now = crossing_index - 1;
          if (now < copy_break) begin
            expect_link(link, 1'b0, sent[link], "header copy");
          end else begin
            relock_at = spec_lock_crossing(link, copy_start + 2, next_lock_n, stream_offset[link]);
            drop_at[link] = relock_at == NEVER ? NEVER :
                spec_drop_crossing(link, copy_start + 2, relock_at, stream_offset[link],
                                   next_loss_n);
            expect_link(link, now >= relock_at && now < drop_at[link], sent[link],
                        "header copy broken once");
            if (now == copy_break + 15) begin
              if (relock_at != NEVER) begin
                broken_copy_locks++;
              end
              if (relock_at != NEVER &&
                  (relock_at != copy_break + (stream_offset[link] >= 4 ? 2 : 3) ||
                   drop_at[link] != relock_at + 6)) begin
                $error("link %0d: lock on %0d and drop on %0d around a copy broken on %0d", link,
                       relock_at, drop_at[link], copy_break);
                errors++;
              end
            end
          end
        end
      end
      clear_copies();
    end

    // The cases below run every link enabled.
    next_enable = '1;

    // A copy of the header on every link at a boundary of 4 or more, and an
    // input link reset on search_start. The header of link j loses its marker
    // on search_start + j, so its run restarts below the copy's, but the
    // header's run reaches 2 again two crossings later and no quiet count
    // reaches 3. Once the copy loses its marker, the header leads and every
    // link locks at its boundary.
    for (int round = 0; round < 3; round++) begin
      next_lock_n = round == 0 ? 1 : round == 1 ? 3 : 7;
      apply_reset();
      $display("crossing %0d: header copy and a header bit error, LOCK_N %0d", crossing_index,
               next_lock_n);
      for (int link = 0; link < LINKS; link++) begin
        stream_offset[link] = high_offsets[link];
        copy_from[link] = crossing_index;
        aligned_now[link] = make_aligned(link, crossing_index);
      end
      repeat (COPY_LEAD_IN) begin
        run_crossing();
        for (int link = 0; link < LINKS; link++) begin
          expect_link(link, 1'b0, sent[link], "header copy before the restart");
        end
      end
      search_start = crossing_index + 1;
      for (int link = 0; link < LINKS; link++) begin
        header_error_at[link] = search_start + link;
        copy_until[link] = search_start + COPY_BREAK_AFTER;
        lock_at[link] = NEVER;
      end
      case_end = search_start + COPY_BREAK_AFTER + AFTER_COPY;
      while (crossing_index < case_end) begin
        next_restart = crossing_index == search_start;
        run_crossing();
        for (int link = 0; link < LINKS; link++) begin
          int now;
          now = crossing_index - 1;
          if (now < copy_until[link]) begin
            expect_link(link, 1'b0, sent[link], "header copy and a header bit error");
          end else begin
            if (lock_at[link] == NEVER) begin
              lock_at[link] = spec_lock_crossing(link, search_start, next_lock_n,
                                                 stream_offset[link]);
            end
            expect_link(link, now >= lock_at[link], sent[link], "header after the copy ends");
          end
        end
      end
      for (int link = 0; link < LINKS; link++) begin
        if (lock_at[link] < copy_until[link] || lock_at[link] >= case_end) begin
          $error("link %0d: the header locks on %0d, the copy ends on %0d", link, lock_at[link],
                 copy_until[link]);
          errors++;
        end
      end
      clear_copies();
    end

    // A copy that starts to follow beside a correct lock drops it on the
    // seventh crossing of its run. Both then follow and the link stays
    // unlocked until the copy loses its marker, when the header locks again.
    for (int round = 0; round < 3; round++) begin
      next_lock_n = round == 0 ? 1 : round == 1 ? 3 : 7;
      apply_reset();
      $display("crossing %0d: copy beside a lock, LOCK_N %0d", crossing_index, next_lock_n);
      search_start = crossing_index + 2;
      for (int link = 0; link < LINKS; link++) begin
        stream_offset[link] = high_offsets[link];
        aligned_now[link] = make_aligned(link, crossing_index);
      end
      wait_for_locks(search_start, 1'b0);
      case_end = 0;
      for (int link = 0; link < LINKS; link++) begin
        copy_from[link] = crossing_index + 2 + link % 3;
        copy_until[link] = copy_from[link] + COPY_FOLLOWS;
        drop_at[link] = copy_from[link] + 6;
        if (copy_until[link] + AFTER_COPY > case_end) begin
          case_end = copy_until[link] + AFTER_COPY;
        end
      end
      while (crossing_index < case_end) begin
        run_crossing();
        for (int link = 0; link < LINKS; link++) begin
          int now;
          now = crossing_index - 1;
          if (now < drop_at[link]) begin
            expect_link(link, 1'b1, sent[link], "copy beside a lock");
          end else if (now < copy_until[link]) begin
            expect_link(link, 1'b0, sent[link], "copy after the drop");
          end else begin
            expect_relock(link, drop_at[link] + 1, now == case_end - 1);
          end
        end
      end
      clear_copies();
    end

    // Headers that start beside a copy the link has locked to. The tags run
    // from the start and the markers appear on header_from, so the header
    // qualifies from header_from on. The copy's cells come out up to
    // header_from + 5, and the lock is dropped on header_from + 6, when the
    // header's run reaches 7.
    for (int round = 0; round < 3; round++) begin
      next_lock_n = round == 0 ? 1 : round == 1 ? 3 : 7;
      apply_reset();
      $display("crossing %0d: headers beside a locked copy, LOCK_N %0d", crossing_index,
               next_lock_n);
      search_start = crossing_index + 2;
      for (int link = 0; link < LINKS; link++) begin
        stream_offset[link] = high_offsets[link];
        copy_from[link] = crossing_index;
        header_from[link] = NEVER;
        aligned_now[link] = make_aligned(link, crossing_index);
      end
      wait_for_locks(search_start, 1'b1);
      for (int link = 0; link < LINKS; link++) begin
        header_from[link] = crossing_index + 1;
        copy_until[link] = header_from[link] + HEADERS_WITH_COPY;
      end
      case_end = copy_until[0] + AFTER_COPY;
      while (crossing_index < case_end) begin
        run_crossing();
        for (int link = 0; link < LINKS; link++) begin
          int now;
          now = crossing_index - 1;
          if (now < header_from[link] + 6) begin
            expect_link(link, 1'b1, window_of(sent[link], sent_next[link], 28),
                        "copy beside the first headers");
          end else if (now < copy_until[link]) begin
            expect_link(link, 1'b0, sent[link], "headers beside the copy");
          end else begin
            expect_relock(link, header_from[link] + 7, now == case_end - 1);
          end
        end
      end
      clear_copies();
    end

    // The copy at k - 4 follows with the header and misses crossing x once,
    // and the header loses its marker on x + 1 (even links) or x + 2 (odd
    // links). x is the first counted crossing after an input link reset on
    // links 0, 1, 4, 5, 8 and 9, and lies nine crossings into the tie, with
    // both runs at 7, on the others. The copy leads at most two quiet
    // crossings in a row, so no link locks until the copy ends on x + 6, and
    // the header locks two crossings later. The search starts on a tag other
    // than 4 to keep offset k - 1 from tying with the header's first run.
    payload_fixed = 1'b1;
    for (int round = 0; round < 3; round++) begin
      next_lock_n = round + 1;
      apply_reset();
      $display("crossing %0d: copy missing once beside a header bit error, LOCK_N %0d",
               crossing_index, next_lock_n);
      copy_start = crossing_index;
      search_start = copy_start + COPY_LEAD_IN;
      if ((front_end_cnum + COPY_LEAD_IN) % CROSSINGS % 8 == 4) begin
        search_start++;
      end
      for (int link = 0; link < LINKS; link++) begin
        stream_offset[link] = high_offsets[link];
        copy_from[link] = copy_start;
        copy_miss_at[link] = search_start + (link / 2 % 2 == 0 ? 0 : DEEP_MISS);
        header_error_at[link] = copy_miss_at[link] + 1 + link % 2;
        copy_until[link] = copy_miss_at[link] + MISS_TO_END;
        aligned_now[link] = make_aligned(link, crossing_index);
      end
      while (crossing_index < search_start) begin
        run_crossing();
        for (int link = 0; link < LINKS; link++) begin
          expect_link(link, 1'b0, sent[link], "copy before the search");
        end
      end

      case_end = search_start + DEEP_MISS + MISS_TO_END + 5;
      while (crossing_index < case_end) begin
        int now;
        next_restart = crossing_index == search_start;
        run_crossing();
        now = crossing_index - 1;
        for (int link = 0; link < LINKS; link++) begin
          int header;
          int copy;
          header = stream_offset[link];
          copy = header - 4;
          expect_link(link, now >= copy_until[link] + 2, sent[link], "copy missing once");

          // The stimulus must give the three quiet crossings that locked to
          // the copy when the quiet count ignored the leader.
          if (now == copy_miss_at[link] + 2 &&
              (log_leader(link, now - 2, search_start) != header ||
               log_leader(link, now - 1, search_start) != (link % 2 == 0 ? copy : header) ||
               log_leader(link, now, search_start) != copy)) begin
            $error("link %0d: crossings %0d to %0d are led by %0d, %0d and %0d", link, now - 2,
                   now, log_leader(link, now - 2, search_start),
                   log_leader(link, now - 1, search_start), log_leader(link, now, search_start));
            errors++;
          end

          if (now == case_end - 1 &&
              spec_lock_crossing(link, search_start, next_lock_n, header) != copy_until[link] + 2)
          begin
            $error("link %0d: the rule locks on %0d, the copy ends on %0d", link,
                   spec_lock_crossing(link, search_start, next_lock_n, header), copy_until[link]);
            errors++;
          end
        end
      end
      clear_copies();
    end
    payload_fixed = 1'b0;

    for (int link = 0; link < LINKS; link++) begin
      stream_offset[link] = offsets_used[link];
    end
    next_enable[DISABLED_LINK] = 1'b0;
    next_lock_n = 3;

    // Random run
    corrupt_rate = 15;
    jump_rate = 5;
    garbage_rate = 10;
    offset_move_rate = 3;
    stray_rate = 20;
    for (int index = 0; index < RANDOM_CROSSINGS; index++) begin
      if (chance(20)) begin
        next_strobe = 1'b0;
      end
      if (chance(20)) begin
        next_restart = 1'b1;
      end
      if (chance(15)) begin
        next_lock_n = 1 + rand_below(7);
        next_loss_n = 2 + rand_below(6);
      end
      if (chance(10)) begin
        next_enable = LINKS'(rand32());
      end
      if (chance(25)) begin
        dying_link = rand_below(LINKS);
        dead_from[dying_link] = crossing_index + 1;
        dead_until[dying_link] = crossing_index + 1 + rand_below(10);
      end
      if (index == RANDOM_CROSSINGS / 2) begin
        apply_reset();
      end
      run_crossing(chance(50) ? SLOT + 1 + rand_below(8) : SLOT);
    end

    if (lock_count < 50 || drop_count < 20 || follower_drop_count < 1 || deliver_count < 1000 ||
        locked_fail_count < 50 || restart_relock_count < 1 || locks_at_offset[0] < 1 ||
        locks_at_offset[OFFSETS-1] < 1) begin
      $error("weak run: %0d locks, %0d drops (%0d beside a follower), %0d deliveries, %0d %s",
             lock_count, drop_count, follower_drop_count, deliver_count, locked_fail_count,
             $sformatf("failed headers, %0d relocks", restart_relock_count));
      errors++;
    end
    $display("%0d crossings: %0d locks, %0d drops, %0d beside a follower, %0d deliveries",
             crossing_index, lock_count, drop_count, follower_drop_count, deliver_count);
    $display("%0d failed headers while locked", locked_fail_count);
    $display("%0d first locks after the bound, %0d locks checked against the bound",
             late_first_locks, bound_locks);
    $display("%0d relocks on the earliest crossing with LOCK_N 1", earliest_relocks);
    $display("%0d of 36 links locked between a copy's break and its return", broken_copy_locks);
    if (broken_copy_locks == 0) begin
      $error("no link locked between a copy's break and its return");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_mt_link_aligner: %0d errors", errors);
    end
    $display("PASS tb_mt_link_aligner");
    $finish;
  end

endmodule
