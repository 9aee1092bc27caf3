`include "mt_defs.vh"

// Unit testbench of the pattern generator with the link aligner behind it
module tb_mt_pattern_gen;

  import mt_lock_rule_pkg::*;

  localparam int LINKS = `MT_IN_LINKS;
  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int ENTRIES = `MT_PATTERN_DEPTH;
  localparam int MAX_TOKENS = 4000;
  localparam int OFFSETS = `MT_OFFSETS;
  localparam int CELLS_W = `MT_CELLS_PER_LINK * `MT_CODE_W;
  localparam int LOCK_N = 3;
  localparam int LOSS_N = 4;
  localparam int RUN_MAX = 7;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic [                     L:0] tok_valid;
  logic [                     L:1] tok_line = '0;
  logic                            tok_start = 1'b0;
  logic [                    11:0] cnum_next = 12'd3500;
  logic                            tok_crossing_reset = 1'b0;
  logic                            s_link_strobe = 1'b0;
  logic [            LINKS*32-1:0] s_link_data = '0;
  logic [               LINKS-1:0] cfg_pattern_source = '0;
  logic [                     2:0] cfg_pattern_length = 3'd4;
  logic [                     4:0] cfg_pattern_slip = '0;
  logic                            cfg_pattern_header = 1'b1;
  logic [                     3:0] cfg_pattern_tag_offset = '0;
  logic [           `MT_RUN_W-1:0] cfg_lock_n = `MT_RUN_W'(LOCK_N);
  logic                            pattern_copy = 1'b0;
  logic [               LINKS-1:0] pattern_restart = '0;
  logic                            pattern_win_read = 1'b0;
  logic                            pattern_win_write = 1'b0;
  logic [                     9:0] pattern_win_addr = '0;
  logic [                     7:0] pattern_win_wdata = '0;
  wire  [                     7:0] pattern_win_rdata;
  wire                             gen_error_event;
  wire                             pattern_upset;
  wire  [            LINKS*32-1:0] gen_word;
  wire  [               LINKS-1:0] gen_fail_high;
  wire  [               LINKS-1:0] gen_fail_low;
  wire  [               LINKS-1:0] gen_parity_fail;
  wire  [               LINKS-1:0] gen_predict_fail;
  wire  [               LINKS-1:0] pattern_restart_link;
  wire  [            LINKS*32-1:0] captured_word;
  wire                             captured_valid;
  wire  [               LINKS-1:0] captured_parity_fail;
  wire  [               LINKS-1:0] captured_predict_fail;
  wire  [`MT_CELLS*`MT_CODE_W-1:0] cell_code;
  wire  [               LINKS-1:0] link_deliver;
  wire  [               LINKS-1:0] link_error;
  wire  [             LINKS*3-1:0] link_tag;
  wire  [               LINKS-1:0] link_locked;
  wire                             aligner_upset;

  assign tok_valid = {tok_line, tok_start};

  always #1 clk = ~clk;

  always @(posedge clk) begin
    tok_line <= {tok_line[L-1:1], tok_start};
  end

  mt_pattern_gen u_gen (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tok_valid             (tok_valid),
      .cnum_next             (cnum_next),
      .tok_crossing_reset    (tok_crossing_reset),
      .s_link_strobe         (s_link_strobe),
      .cfg_pattern_source    (cfg_pattern_source),
      .cfg_pattern_length    (cfg_pattern_length),
      .cfg_pattern_slip      (cfg_pattern_slip),
      .cfg_pattern_header    (cfg_pattern_header),
      .cfg_pattern_tag_offset(cfg_pattern_tag_offset),
      .pattern_copy          (pattern_copy),
      .pattern_restart       (pattern_restart),
      .pattern_win_read      (pattern_win_read),
      .pattern_win_write     (pattern_win_write),
      .pattern_win_addr      (pattern_win_addr),
      .pattern_win_wdata     (pattern_win_wdata),
      .pattern_win_rdata     (pattern_win_rdata),
      .gen_error_event       (gen_error_event),
      .pattern_upset         (pattern_upset),
      .gen_word              (gen_word),
      .gen_fail_high         (gen_fail_high),
      .gen_fail_low          (gen_fail_low),
      .gen_parity_fail       (gen_parity_fail),
      .gen_predict_fail      (gen_predict_fail),
      .pattern_restart_link  (pattern_restart_link)
  );

  mt_link_aligner u_aligner (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_link_data          (s_link_data),
      .s_link_strobe        (s_link_strobe),
      .tok_valid            (tok_valid),
      .align_restart        (1'b0),
      .cfg_pattern_source   (cfg_pattern_source),
      .cfg_pattern_slip     (cfg_pattern_slip),
      .gen_word             (gen_word),
      .gen_fail_high        (gen_fail_high),
      .gen_fail_low         (gen_fail_low),
      .gen_parity_fail      (gen_parity_fail),
      .gen_predict_fail     (gen_predict_fail),
      .pattern_restart_link (pattern_restart_link),
      .cfg_link_enable      ({LINKS{1'b1}}),
      .cfg_lock_n           (cfg_lock_n),
      .cfg_loss_n           (`MT_LOSS_W'(LOSS_N)),
      .cell_code            (cell_code),
      .link_deliver         (link_deliver),
      .link_error           (link_error),
      .link_tag             (link_tag),
      .link_locked          (link_locked),
      .captured_word        (captured_word),
      .captured_valid       (captured_valid),
      .captured_parity_fail (captured_parity_fail),
      .captured_predict_fail(captured_predict_fail),
      .upset                (aligner_upset)
  );

  // Reference model of the pattern memory as software wrote it
  logic [31:0] stored            [   ENTRIES] [LINKS];
  logic        stored_parity     [   ENTRIES] [LINKS];

  // Settings and history per token, from the specification
  int          errors = 0;
  int          checks = 0;
  int          token = 0;
  int          number            [MAX_TOKENS];
  bit          strobe_of         [MAX_TOKENS];
  bit          owned_of          [MAX_TOKENS];
  int          read_for          [MAX_TOKENS];
  int          read_entry        [MAX_TOKENS];
  logic [31:0] read_word         [MAX_TOKENS] [LINKS];
  bit          read_parity_fail  [MAX_TOKENS] [LINKS];
  int          predict_fails = 0;
  int          parity_fails = 0;
  int          events_seen = 0;
  int          restarts_seen = 0;

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_pattern_gen: %s (token %0d, t=%0t)", msg, token, $time);
  endtask

  function automatic int length_of(input logic [2:0] code);
    return 1 << (code > 4 ? 4 : code);
  endfunction

  function automatic logic [2:0] tag_of(input int crossing, input logic [3:0] offset);
    return 3'(((crossing - offset + CROSSINGS) % CROSSINGS) % 8);
  endfunction

  function automatic logic [31:0] generated(input logic [31:0] word, input int crossing,
                                            input bit header, input logic [3:0] offset);
    return header ? {1'b1, tag_of(crossing, offset), word[27:0]} : word;
  endfunction

  // Word captured for slip k from the entries of crossings n and n + 1
  function automatic logic [31:0] slipped(input logic [31:0] now, input logic [31:0] next,
                                          input int k);
    logic [63:0] pair;
    pair = {now, next};
    return pair[63-k-:32];
  endfunction

  function automatic int after(input int crossing, input int steps);
    return (crossing + steps) % CROSSINGS;
  endfunction

  // The read of a slot: entry ((m + 2) mod 3564) mod length, with the settings after the copy
  task automatic note_read(input int t);
    int target;
    int entry;
    owned_of[t] = |cfg_pattern_source;
    target = after(number[t], 2);
    read_for[t] = target;
    entry = target % length_of(cfg_pattern_length);
    read_entry[t] = entry;
    for (int j = 0; j < LINKS; j++) begin
      read_word[t][j] =
          generated(stored[entry][j], target, cfg_pattern_header, cfg_pattern_tag_offset);
      read_parity_fail[t][j] = (^stored[entry][j]) != stored_parity[entry][j];
    end
  endtask

  // Link lock model, fed with the captured words the capture check expects
  logic [       31:0] model_word         [     LINKS];
  bit                 model_high         [     LINKS];
  bit                 model_low          [     LINKS];
  logic [       31:0] lock_words         [     LINKS] [      3];
  bit                 lock_high          [     LINKS] [      2];
  bit                 lock_low           [     LINKS] [      2];
  int                 lock_slip          [     LINKS] [      2];
  logic [        2:0] lock_valid         [     LINKS];
  int                 lock_run           [     LINKS] [OFFSETS];
  int                 lock_quiet         [     LINKS];
  int                 lock_quiet_by      [     LINKS];
  bit                 lock_on            [     LINKS];
  int                 lock_offset        [     LINKS];
  int                 lock_loss          [     LINKS];
  bit                 expect_locked      [     LINKS];
  bit                 expect_deliver     [     LINKS];
  logic [CELLS_W-1:0] expect_cells       [     LINKS];
  logic [        2:0] expect_tag         [     LINKS];
  logic [OFFSETS-1:0] qualified_log      [MAX_TOKENS] [  LINKS];
  int                 restarted_at       [     LINKS];
  logic [  LINKS-1:0] seen_locked        [MAX_TOKENS];
  logic [  LINKS-1:0] seen_deliver       [MAX_TOKENS];
  logic [  LINKS-1:0] seen_error         [MAX_TOKENS];
  logic [CELLS_W-1:0] seen_cells         [MAX_TOKENS] [  LINKS];
  int                 model_locks = 0;
  int                 model_drops = 0;
  int                 follower_drops = 0;
  int                 bound_checks = 0;

  function automatic bit tag_follows(input logic [2:0] tag, input logic [2:0] earlier);
    return (tag == 3'(earlier + 3'd1)) || (tag == 3'd0 && earlier == 3'd3);
  endfunction

  function automatic logic [CELLS_W-1:0] codes_of(input logic [31:0] word);
    return {word[6:0], word[13:7], word[20:14], word[27:21]};
  endfunction

  function automatic void lock_reset();
    for (int j = 0; j < LINKS; j++) begin
      for (int w = 0; w < 3; w++) lock_words[j][w] = '0;
      for (int w = 0; w < 2; w++) begin
        lock_high[j][w] = 1'b0;
        lock_low[j][w]  = 1'b0;
        lock_slip[j][w] = 0;
      end
      lock_valid[j] = '0;
      for (int o = 0; o < OFFSETS; o++) lock_run[j][o] = 0;
      lock_quiet[j] = 0;
      lock_quiet_by[j] = -1;
      lock_on[j] = 1'b0;
      lock_offset[j] = 0;
      lock_loss[j] = 0;
      restarted_at[j] = -1;
    end
  endfunction

  // One crossing of every link: the search, the lock and what it delivers
  task automatic lock_step(input int t, input int k, input logic [LINKS-1:0] restart);
    for (int j = 0; j < LINKS; j++) begin
      bit          qualifies[OFFSETS];
      bit          counted;
      bit          flagged;
      logic [31:0] word;
      int          o;

      lock_words[j][2] = lock_words[j][1];
      lock_words[j][1] = lock_words[j][0];
      lock_words[j][0] = model_word[j];
      lock_high[j][1] = lock_high[j][0];
      lock_high[j][0] = model_high[j];
      lock_low[j][1] = lock_low[j][0];
      lock_low[j][0] = model_low[j];
      lock_slip[j][1] = lock_slip[j][0];
      lock_slip[j][0] = k;
      lock_valid[j] = {lock_valid[j][1:0], strobe_of[t]};

      // Restart onto a new stream: the words captured before it are not valid
      if (restart[j]) begin
        lock_valid[j][2:1] = 2'b00;
        lock_on[j] = 1'b0;
        lock_quiet[j] = 0;
        lock_loss[j] = 0;
        for (int r = 0; r < OFFSETS; r++) lock_run[j][r] = 0;
        restarted_at[j] = t;
      end

      counted = lock_valid[j] == 3'b111;
      for (int r = 0; r < OFFSETS; r++) begin
        logic [31:0] now;
        logic [31:0] earlier;
        bit          words_valid;
        now = 32'({lock_words[j][1], lock_words[j][0]} >> r);
        earlier = 32'({lock_words[j][2], lock_words[j][1]} >> r);
        words_valid = r == 0 ? lock_valid[j][1:0] == 2'b11 : lock_valid[j] == 3'b111;
        qualifies[r] = words_valid && now[31] && tag_follows(now[30:28], earlier[30:28]);
        qualified_log[t][j][r] = qualifies[r];
        lock_run[j][r] = !(counted && qualifies[r]) ? 0 :
            lock_run[j][r] == RUN_MAX ? RUN_MAX : lock_run[j][r] + 1;
      end

      if (!lock_on[j]) begin
        int leader;
        leader =
            search_step(lock_quiet[j], lock_quiet_by[j], lock_run[j], counted, int'(cfg_lock_n));
        if (leader >= 0) begin
          lock_on[j] = 1'b1;
          lock_offset[j] = leader;
          lock_loss[j] = 0;
          model_locks++;
        end
      end else begin
        bit lost;
        bit follower;
        follower = 1'b0;
        lock_loss[j] = qualifies[lock_offset[j]] ? 0 : lock_loss[j] + 1;
        lost = lock_loss[j] >= LOSS_N;
        for (int r = 0; r < OFFSETS; r++) begin
          if (r != lock_offset[j] && lock_run[j][r] == RUN_MAX) follower = 1'b1;
        end
        if (lost || follower) begin
          lock_on[j]   = 1'b0;
          lock_loss[j] = 0;
          for (int r = 0; r < OFFSETS; r++) lock_run[j][r] = 0;
          model_drops++;
          if (follower) follower_drops++;
        end
      end

      // The aligned word takes bits 31:o of cur and o - 1:0 of prev. Each
      // captured word holds W(n) in bits 31:k and W(n + 1) in bits k - 1:0.
      o = lock_offset[j];
      word = 32'({lock_words[j][1], lock_words[j][0]} >> o);
      flagged = lock_high[j][0] || (lock_low[j][0] && o < lock_slip[j][0]) ||
          (o > 0 && lock_low[j][1] && lock_slip[j][1] > 0) ||
          (o > 0 && lock_high[j][1] && o > lock_slip[j][1]);
      expect_locked[j] = lock_on[j];
      expect_deliver[j] = lock_on[j] && qualifies[o] && !flagged;
      expect_cells[j] = expect_deliver[j] ? codes_of(word) : '0;
      expect_tag[j] = word[30:28];
    end
  endtask

  function automatic bit clear_search(input int j, input int first, input int last,
                                      input int offset);
    for (int r = 0; r < OFFSETS; r++) begin
      if (r != offset) begin
        if (qualified_log[first][j][r]) return 1'b0;
        for (int c = first + 1; c <= last; c++) begin
          if (qualified_log[c-1][j][r] && qualified_log[c][j][r]) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Outputs of token t against the model, in cycle 4. A restarted link with
  // no other offset qualifying on its first counted crossing or twice in a
  // row is locked within max(LOCK_N, 3) + 2 crossings of the restart.
  task automatic check_links(input int t, input logic [LINKS-1:0] source, input int k);
    checks++;
    seen_locked[t]  = link_locked;
    seen_deliver[t] = link_deliver;
    seen_error[t]   = link_error;
    for (int j = 0; j < LINKS; j++) begin
      seen_cells[t][j] = cell_code[CELLS_W*j+:CELLS_W];
      if (link_locked[j] !== expect_locked[j] || link_deliver[j] !== expect_deliver[j] ||
          link_error[j] !== !expect_deliver[j] ||
          cell_code[CELLS_W*j+:CELLS_W] !== expect_cells[j] ||
          (expect_deliver[j] && link_tag[3*j+:3] !== expect_tag[j]))
        fail($sformatf(
             "link %0d lock %b deliver %b error %b cells %h tag %0d, expected %b %b %b %h %0d",
             j,
             link_locked[j],
             link_deliver[j],
             link_error[j],
             cell_code[CELLS_W*j+:CELLS_W],
             link_tag[3*j+:3],
             expect_locked[j],
             expect_deliver[j],
             !expect_deliver[j],
             expect_cells[j],
             expect_tag[j]
             ));
      if (restarted_at[j] >= 0 && t == restarted_at[j] + 4 && source[j] && clear_search(
              j, restarted_at[j] + 2, t, k
          )) begin
        bound_checks++;
        if (link_locked[j] !== 1'b1)
          fail($sformatf("link %0d not locked four crossings after its restart", j));
      end
    end
  endtask

  // Captured word, failure bits and count event of token t against the specification
  logic [LINKS-1:0] counted_links;

  task automatic check_capture(input int t, input logic [LINKS-1:0] source, input int k);
    bit wrong_now;
    bit wrong_next;
    logic [31:0] expect_word;
    logic [31:0] mask;
    bit parity_now;
    bit parity_next;
    counted_links = '0;
    for (int j = 0; j < LINKS; j++) begin
      model_word[j] = '0;
      model_high[j] = 1'b0;
      model_low[j]  = 1'b0;
    end
    if (!strobe_of[t]) begin
      if (captured_word !== '0 || captured_valid !== 1'b0 || captured_parity_fail !== '0 ||
          captured_predict_fail !== '0)
        fail("word without a strobe not zero, or flagged");
      return;
    end
    if (captured_valid !== 1'b1) fail("captured_valid low after a strobe");
    wrong_now  = (t < 2) || !owned_of[t-2] || read_for[t-2] != number[t];
    wrong_next = (t < 1) || !owned_of[t-1] || read_for[t-1] != after(number[t], 1);
    for (int j = 0; j < LINKS; j++) begin
      checks++;
      if (!source[j]) begin
        if (captured_word[32*j+:32] !== s_link_data[32*j+:32])
          fail($sformatf("link %0d on the deserializer captured %h", j, captured_word[32*j+:32]));
        if (captured_parity_fail[j] !== 1'b0 || captured_predict_fail[j] !== 1'b0)
          fail($sformatf("link %0d on the deserializer flagged", j));
        model_word[j] = s_link_data[32*j+:32];
        continue;
      end
      parity_now  = (t >= 2) && owned_of[t-2] && read_parity_fail[t-2][j];
      parity_next = (k > 0) && (t >= 1) && owned_of[t-1] && read_parity_fail[t-1][j];
      if (captured_parity_fail[j] !== (parity_now | parity_next))
        fail($sformatf(
             "link %0d parity failure %b, expected %b",
             j,
             captured_parity_fail[j],
             parity_now | parity_next
             ));
      if (captured_predict_fail[j] !== (wrong_now | (k > 0 && wrong_next)))
        fail($sformatf(
             "link %0d prediction failure %b, expected %b (read for %0d/%0d, crossing %0d)",
             j,
             captured_predict_fail[j],
             wrong_now | (k > 0 && wrong_next),
             read_for[t-2],
             read_for[t-1],
             number[t]
             ));
      if (wrong_now | parity_now | (k > 0 && (wrong_next | parity_next))) counted_links[j] = 1'b1;
      // Words read in a slot that did not own the memory have no defined content
      mask = '0;
      if (t >= 2 && owned_of[t-2]) mask |= 32'hFFFF_FFFF << k;
      if (k > 0 && t >= 1 && owned_of[t-1]) mask |= ~(32'hFFFF_FFFF << k);
      expect_word = slipped(t >= 2 ? read_word[t-2][j] : '0, t >= 1 ? read_word[t-1][j] : '0, k);
      // A slot that did not own the memory staged zero words.
      model_word[j] = slipped(
          t >= 2 && owned_of[t-2] ? read_word[t-2][j] : '0,
          t >= 1 && owned_of[t-1] ? read_word[t-1][j] : '0,
          k
      );
      model_high[j] = wrong_now | parity_now;
      model_low[j] = k > 0 && (wrong_next | parity_next);
      if ((captured_word[32*j+:32] & mask) !== (expect_word & mask))
        fail($sformatf(
             "link %0d captured %h, expected %h (mask %h)",
             j,
             captured_word[32*j+:32],
             expect_word,
             mask
             ));
    end
    if (|(captured_predict_fail & source)) predict_fails++;
    if (|(captured_parity_fail & source)) parity_fails++;
  endtask

  // Window access through the generator's ports
  task automatic window_write(input int entry, input int word, input int byte_index,
                              input logic [7:0] data);
    // Applied at slot phase 3 to 9 only, as register writes are
    @(negedge clk);
    pattern_win_write = 1'b1;
    pattern_win_addr  = {4'(entry), 4'(word), 2'(byte_index)};
    pattern_win_wdata = data;
    @(negedge clk);
    pattern_win_write = 1'b0;
    stored[entry][word][8*byte_index+:8] = data;
    stored_parity[entry][word] = ^stored[entry][word];
  endtask

  task automatic window_read_check(input int entry, input int word, input int byte_index);
    logic [7:0] expect_byte;
    expect_byte = stored[entry][word][8*byte_index+:8];
    @(negedge clk);
    pattern_win_read = 1'b1;
    pattern_win_addr = {4'(entry), 4'(word), 2'(byte_index)};
    @(negedge clk);
    pattern_win_read = 1'b0;
    checks++;
    if (pattern_win_rdata !== expect_byte)
      fail($sformatf(
           "window read of entry %0d word %0d byte %0d: %h, expected %h",
           entry,
           word,
           byte_index,
           pattern_win_rdata,
           expect_byte
           ));
    @(negedge clk);
    if (pattern_win_rdata !== expect_byte) fail("window read byte not held");
  endtask

  // One token: strobe and fast command at position 0, the copy at position 1, and an optional
  // window action in the phases where the configuration unit would apply it
  typedef enum {
    WINDOW_NONE,
    WINDOW_WRITE,
    WINDOW_READ
  } window_t;

  logic [LINKS-1:0] source_at_capture;
  logic [LINKS-1:0] pending_restart = '0;
  logic [LINKS-1:0] due_restart = '0;
  int               slip_at_capture;
  int               deliver_expect       [int];

  task automatic run_token(input bit strobe, input bit crossing_reset, input bit copy,
                           input logic [LINKS-1:0] new_source, input logic [2:0] new_length,
                           input logic [4:0] new_slip, input bit new_header,
                           input logic [3:0] new_offset, input window_t window = WINDOW_NONE,
                           input int w_entry = 0, input int w_word = 0, input int w_byte = 0,
                           input logic [7:0] w_data = 0);
    logic [LINKS-1:0] restart_expect;
    int t;
    t = token;
    @(negedge clk);
    tok_start = 1'b1;
    s_link_strobe = strobe;
    tok_crossing_reset = strobe & crossing_reset;
    for (int j = 0; j < LINKS; j++) s_link_data[32*j+:32] = $urandom();
    number[t] = (strobe & crossing_reset) ? 0 : cnum_next;
    strobe_of[t] = strobe;
    source_at_capture = cfg_pattern_source;
    slip_at_capture = cfg_pattern_slip;

    // Position 1: check the capture, copy the settings
    @(negedge clk);
    tok_start = 1'b0;
    s_link_strobe = 1'b0;
    tok_crossing_reset = 1'b0;
    cnum_next = (number[t] == CROSSINGS - 1) ? 0 : number[t] + 1;
    check_capture(t, source_at_capture, slip_at_capture);
    lock_step(t, slip_at_capture, due_restart);
    restart_expect = '0;
    if (copy) begin
      restart_expect = (new_source ^ cfg_pattern_source) |
          (new_source & ((new_slip != cfg_pattern_slip) ? '1 : '0));
      pattern_copy = 1'b1;
      pattern_restart = restart_expect;
    end
    @(posedge clk);
    if (copy) begin
      cfg_pattern_source = new_source;
      cfg_pattern_length = new_length;
      cfg_pattern_slip = new_slip;
      cfg_pattern_header = new_header;
      cfg_pattern_tag_offset = new_offset;
    end
    @(negedge clk);
    pattern_copy = 1'b0;
    pattern_restart = '0;
    note_read(t);
    if (copy) pending_restart = restart_expect;

    // Positions 2 to 12
    for (int p = 2; p < SLOT; p++) begin
      if (p == 2) begin
        if (pattern_restart_link !== (due_restart)) fail("restart at position 2 wrong");
        if (|due_restart) restarts_seen++;
        due_restart = '0;
      end else if (pattern_restart_link !== '0) begin
        fail("restart outside position 2");
      end
      if (p == 4) begin
        if (gen_error_event !== (|counted_links)) fail("gen_error_event wrong");
        if (gen_error_event) events_seen++;
        check_links(t, source_at_capture, slip_at_capture);
      end else if (gen_error_event !== 1'b0) begin
        fail("gen_error_event outside position 4");
      end
      if (p == 5 && deliver_expect.exists(t)) begin
        checks++;
        for (int j = 0; j < LINKS; j++) begin
          if (source_at_capture[j] && link_deliver[j] !== deliver_expect[t][0])
            fail($sformatf(
                 "link %0d delivery %b, expected %b", j, link_deliver[j], deliver_expect[t][0]));
        end
      end
      if (p == 4 && window == WINDOW_WRITE) begin
        window_write(w_entry, w_word, w_byte, w_data);
        p++;
      end else if (p == 4 && window == WINDOW_READ) begin
        window_read_check(w_entry, w_word, w_byte);
        p += 2;
      end else if (p < SLOT - 1) begin
        @(negedge clk);
      end
    end
    token++;
    due_restart = pending_restart;
    pending_restart = '0;
  endtask

  task automatic idle_token();
    run_token(1'b1, 1'b0, 1'b0, '0, 0, 0, 0, 0);
  endtask

  task automatic keep_token(input bit strobe = 1'b1, input bit crossing_reset = 1'b0);
    run_token(strobe, crossing_reset, 1'b0, '0, 0, 0, 0, 0);
  endtask

  task automatic commit_token(input logic [LINKS-1:0] source, input logic [2:0] length,
                              input logic [4:0] slip, input bit header, input logic [3:0] offset);
    run_token(1'b1, 1'b0, 1'b1, source, length, slip, header, offset);
  endtask

  // Parity row of an entry as stored in the RAM array
  task automatic check_parity_rows();
    for (int e = 0; e < ENTRIES; e++) begin
      for (int j = 0; j < LINKS; j++) begin
        checks++;
        if (u_gen.u_memory.g_array.mem_reg[8*e+6][j] !== stored_parity[e][j])
          fail($sformatf(
               "parity bit of entry %0d word %0d is %b",
               e,
               j,
               u_gen.u_memory.g_array.mem_reg[8*e+6][j]
               ));
      end
    end
  endtask

  localparam logic [LINKS-1:0] MIXED = 12'b1011_0110_1101;
  localparam logic [4:0] COPY_SLIP = 5'd20;
  localparam int COPY_HOLD = 16;
  localparam int FIRST_ENTRY = 2;
  localparam int DEEP_MISS = 9;
  localparam int COPY_SEARCH = 24;

  // Copy of the header missing once, then a header bit error one crossing
  // later on even links and two on odd ones. The miss falls on the first
  // counted crossing of the search on links 0, 1, 4, 5, 8 and 9, and nine
  // crossings into the tie on the others.
  function automatic int miss_crossing(input int first, input int j);
    return first + (j / 2 % 2 == 0 ? 0 : DEEP_MISS);
  endfunction

  // Header and counting code as stored. With bits 2:0 of the payload clear
  // no window that overlaps them takes its marker from the payload, so only
  // the header and the copy follow.
  function automatic logic [31:0] copy_word(input int entry, input int j);
    int miss;
    int header_error;
    miss = miss_crossing(FIRST_ENTRY, j) % ENTRIES;
    header_error = (miss + 1 + j % 2) % ENTRIES;
    return {entry != header_error, 3'(entry), entry != miss, 3'(entry), 4'(j), 20'hA_5C38};
  endfunction

  // Loaded straight into the array with its parity, because 768 byte writes
  // through the window would lengthen the run by half.
  task automatic preload_word(input int entry, input int j, input logic [31:0] value);
    u_gen.u_memory.g_array.mem_reg[8*entry+j/2][32*(j%2)+:32] = value;
    u_gen.u_memory.g_array.mem_reg[8*entry+6][j] = ^value;
    stored[entry][j] = value;
    stored_parity[entry][j] = ^value;
  endtask

  // Leader of token t in a search whose first counted crossing is first
  function automatic int leader_of(input int j, input int first, input int t);
    int run[OFFSETS];
    for (int r = 0; r < OFFSETS; r++) begin
      run[r] = 0;
      for (int c = first; c <= t; c++) begin
        run[r] = !qualified_log[c][j][r] ? 0 : run[r] == RUN_MAX ? RUN_MAX : run[r] + 1;
      end
    end
    return quiet_leader(run);
  endfunction

  // Restart onto the copy's stream with the given slip, timed so that the
  // search counts from a crossing that takes entry FIRST_ENTRY, after a
  // commit that switches the generator off when asked. The copy leads at
  // most two quiet crossings in a row, so no link locks. The tokens are run
  // from one call, because the simulator's C++ of each inlined call is large.
  task automatic copy_search(input logic [4:0] slip, input bit switch_off);
    int  target;
    int  first;
    int  left;
    bit  off;
    bit  commit;

    target = -1;
    left = COPY_SEARCH;
    off = switch_off;
    while (left > 0) begin
      commit = off || (target < 0 && after(cnum_next, 3) % ENTRIES == FIRST_ENTRY);
      if (commit && !off) target = token;
      else if (target >= 0) left--;
      run_token(1'b1, 1'b0, commit, off ? '0 : '1, 3'd4, off ? 5'd0 : slip, 1'b0, 4'd0);
      off = 1'b0;
    end
    first = target + 3;

    for (int t = target + 1; t < token; t++) begin
      if (seen_locked[t] !== '0 || seen_deliver[t] !== '0 || seen_error[t] !== '1)
        fail($sformatf(
             "token %0d, copy missing once, LOCK_N %0d: locked %b, delivering %b, flagged %b",
             t,
             cfg_lock_n,
             seen_locked[t],
             seen_deliver[t],
             seen_error[t]
             ));
      for (int j = 0; j < LINKS; j++) begin
        if (seen_cells[t][j] !== '0)
          fail($sformatf("token %0d link %0d with the copy: cells %h", t, j, seen_cells[t][j]));
      end
    end

    // The stored words must give the three quiet crossings that locked to the
    // copy when the quiet count ignored the leader.
    for (int j = 0; j < LINKS; j++) begin
      int miss;
      int leaders[3];
      miss = miss_crossing(first, j);
      for (int i = 0; i < 3; i++) leaders[i] = leader_of(j, first, miss + i);
      checks++;
      if (leaders[0] != slip || leaders[1] != (j % 2 == 0 ? slip - 4 : slip) ||
          leaders[2] != slip - 4)
        fail($sformatf(
             "link %0d, slip %0d: tokens %0d to %0d led by %0d, %0d and %0d",
             j,
             slip,
             miss,
             miss + 2,
             leaders[0],
             leaders[1],
             leaders[2]
             ));
    end
  endtask

  initial begin
    lock_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) idle_token();

    // Load every word through the window, one byte write per slot
    for (int e = 0; e < ENTRIES; e++) begin
      for (int j = 0; j < LINKS; j++) begin
        logic [31:0] value;
        value = $urandom();
        for (int b = 0; b < 4; b++) begin
          run_token(1'b1, 1'b0, 1'b0, '0, 0, 0, 0, 0, WINDOW_WRITE, e, j, b, value[8*b+:8]);
        end
      end
    end
    check_parity_rows();
    for (int i = 0; i < 40; i++) begin
      run_token(1'b1, 1'b0, 1'b0, '0, 0, 0, 0, 0, WINDOW_READ, $urandom_range(0, ENTRIES - 1),
                $urandom_range(0, LINKS - 1), $urandom_range(0, 3));
    end

    // Every length, slips 0, 1, 8 and 31, header written and as stored
    for (int length = 0; length <= 4; length++) begin
      for (int s = 0; s < 4; s++) begin
        for (int header = 1; header >= 0; header--) begin
          logic [4:0] slip;
          slip = (s == 0) ? 0 : (s == 1) ? 1 : (s == 2) ? 8 : 31;
          commit_token(MIXED, 3'(length), slip, header[0], 4'($urandom_range(0, 15)));
          repeat (6) keep_token();
        end
      end
    end

    // A missing strobe
    keep_token(1'b0);
    repeat (3) keep_token();

    // Crossing reset off the wrap with slip 8 and the aligner locked at 8: crossings 0 and 1 are
    // not delivered, crossing 2 is
    commit_token(MIXED, 3'd4, 5'd8, 1'b1, 4'd0);
    repeat (12) keep_token();
    // The reset follows a crossing 8m + 7, as in the specification's example, so the tags of the
    // entries staged for 8m + 8 and 8m + 9 and of crossing 2 still follow one another
    while (cnum_next % 8 != 7) keep_token();
    deliver_expect[token] = 1;
    keep_token();
    deliver_expect[token]   = 0;
    deliver_expect[token+1] = 0;
    deliver_expect[token+2] = 1;
    keep_token(1'b1, 1'b1);
    repeat (4) keep_token();

    // The wrap from 3563 to 0 costs nothing
    // The numbers jump to 3559, as after a crossing reset, and run on for three slots first
    cnum_next = CROSSINGS - 5;
    repeat (3) keep_token();
    repeat (4) begin
      int count_before;
      count_before = predict_fails;
      keep_token();
      if (predict_fails != count_before) fail("prediction failure at the wrap");
    end

    // Numbers a, a + 5, a + 2: the entry staged for a + 2 is on time, the next one is not
    begin
      int first;
      int count_before;
      first = number[token-1];
      cnum_next = after(first, 5);
      keep_token();
      cnum_next = after(first, 2);
      count_before = predict_fails;
      keep_token();
      if (predict_fails != count_before + 1) fail("late entry after an on-time one not flagged");
      repeat (3) keep_token();
    end

    // A flipped bit in the RAM array fails parity on replay of that word
    begin
      int count_before;
      count_before = parity_fails;
      u_gen.u_memory.g_array.mem_reg[8*5+1][40] = ~u_gen.u_memory.g_array.mem_reg[8*5+1][40];
      stored[5][3][8] = ~stored[5][3][8];
      repeat (40) keep_token();
      if (parity_fails == count_before) fail("no parity failure seen after the flip");
    end

    // Stored words whose cell 4j code is 0x40 | e << 3 | m in entry e: with 16
    // entries the copy four bits below the header follows exactly like it, so
    // no link locks and every link is flagged. With 2 entries the copy fails
    // on every other crossing and the header locks. Back at 16 entries the
    // copy's run reaches 7 beside the lock, which is dropped on that crossing.
    commit_token('0, 3'd4, 5'd0, 1'b1, 4'd0);
    repeat (3) keep_token();
    for (int e = 0; e < ENTRIES; e++) begin
      for (int j = 0; j < LINKS; j++) begin
        run_token(1'b1, 1'b0, 1'b0, '0, 0, 0, 0, 0, WINDOW_WRITE, e, j, 3, {
                  stored[e][j][31:28], 1'b1, 3'(e)});
      end
    end
    begin
      int held_from;
      int length_two_at;
      int back_at;
      int run;
      int drop_at;
      commit_token('1, 3'd4, COPY_SLIP, 1'b1, 4'd0);
      held_from = token;
      repeat (COPY_HOLD) keep_token();
      for (int t = held_from; t < token; t++) begin
        if (seen_locked[t] !== '0 || seen_deliver[t] !== '0 || seen_error[t] !== '1)
          fail($sformatf(
               "token %0d with a copy of the header: locked %b, delivering %b, flagged %b",
               t,
               seen_locked[t],
               seen_deliver[t],
               seen_error[t]
               ));
        for (int j = 0; j < LINKS; j++) begin
          if (seen_cells[t][j] !== '0)
            fail($sformatf(
                 "token %0d link %0d with a copy of the header: cells %h", t, j, seen_cells[t][j]));
        end
      end

      commit_token('1, 3'd1, COPY_SLIP, 1'b1, 4'd0);
      length_two_at = token;
      repeat (COPY_HOLD) keep_token();
      for (int t = token - 4; t < token; t++) begin
        for (int j = 0; j < LINKS; j++) begin
          if (seen_locked[t][j] !== 1'b1 || seen_deliver[t][j] !== 1'b1 ||
              seen_cells[t][j] !== codes_of(
                  read_word[t-2][j]
              ))
            fail($sformatf(
                 "token %0d link %0d, broken copy: locked %b, delivering %b, cells %h, expected %h",
                 t,
                 j,
                 seen_locked[t][j],
                 seen_deliver[t][j],
                 seen_cells[t][j],
                 codes_of(
                     read_word[t-2][j]
                 )
                 ));
        end
      end

      // The copy's run, from the entries read for each crossing
      commit_token('1, 3'd4, COPY_SLIP, 1'b1, 4'd0);
      back_at = token;
      repeat (COPY_HOLD) keep_token();
      run = 0;
      drop_at = -1;
      for (int t = length_two_at + 3; t < token; t++) begin
        run = !tag_follows(3'(read_entry[t-2]), 3'(read_entry[t-3])) ? 0 :
            run == RUN_MAX ? RUN_MAX : run + 1;
        if (t > back_at && run == RUN_MAX && drop_at < 0) drop_at = t;
      end
      if (drop_at < 0 || drop_at > back_at + 9)
        fail($sformatf(
             "copy's run reaches 7 on token %0d, length 16 from token %0d", drop_at, back_at));
      for (int t = back_at; t < token; t++) begin
        for (int j = 0; j < LINKS; j++) begin
          if (seen_locked[t][j] !== (t < drop_at) || seen_deliver[t][j] !== (t < drop_at) ||
              seen_error[t][j] !== (t >= drop_at) ||
              seen_cells[t][j] !== (t < drop_at ? codes_of(
                  read_word[t-2][j]
              ) : '0))
            fail($sformatf(
                 "token %0d link %0d, copy's run 7 on %0d: lock %b, delivery %b, flag %b, cells %h",
                 t,
                 j,
                 drop_at,
                 seen_locked[t][j],
                 seen_deliver[t][j],
                 seen_error[t][j],
                 seen_cells[t][j]
                 ));
        end
      end
    end

    // Stored headers and counting codes played as stored, through a switch to
    // the generator and a slip change at LOCK_N 1 to 3
    commit_token('0, 3'd4, 5'd0, 1'b0, 4'd0);
    for (int e = 0; e < ENTRIES; e++) begin
      for (int j = 0; j < LINKS; j++) preload_word(e, j, copy_word(e, j));
    end
    for (int search = 0; search < 6; search++) begin
      cfg_lock_n = `MT_RUN_W'(1 + search / 2);
      copy_search(search % 2 == 0 ? COPY_SLIP : 5'd8, search == 2 || search == 4);
    end
    cfg_lock_n = `MT_RUN_W'(LOCK_N);

    // Read-modify-write after the run: sources off, the flipped word rewritten
    commit_token('0, 3'd4, 5'd0, 1'b1, 4'd0);
    repeat (3) keep_token();
    for (int b = 0; b < 4; b++) begin
      run_token(1'b1, 1'b0, 1'b0, '0, 0, 0, 0, 0, WINDOW_WRITE, 5, 3, b, 8'($urandom()));
    end
    check_parity_rows();
    for (int b = 0; b < 4; b++) run_token(1'b1, 1'b0, 1'b0, '0, 0, 0, 0, 0, WINDOW_READ, 5, 3, b);

    $display("lock model: %0d locks, %0d drops, %0d beside a follower", model_locks, model_drops,
             follower_drops);
    $display("%0d restarted links checked against the lock bound", bound_checks);
    if (model_locks == 0 || follower_drops == 0 || bound_checks == 0) fail("lock cases too rare");
    if (predict_fails == 0 || events_seen == 0 || restarts_seen == 0)
      fail($sformatf(
           "cases too rare: %0d prediction failures, %0d events, %0d restarts",
           predict_fails,
           events_seen,
           restarts_seen
           ));
    if (pattern_upset !== 1'b0 || aligner_upset !== 1'b0) fail("upset flagged");
    if (errors != 0) $fatal(1, "FAIL tb_mt_pattern_gen: %0d errors in %0d checks", errors, checks);
    $display("PASS tb_mt_pattern_gen: %0d checks, %0d tokens", checks, token);
    $finish;
  end

endmodule

bind mt_ram_1rw mt_ram_1rw_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mt_ram_1rw_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_en     (s_en),
    .s_we     (s_we),
    .s_addr   (s_addr),
    .s_wr_data(s_wr_data),
    .m_rd_data(m_rd_data)
);
