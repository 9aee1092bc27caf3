// Link aligner testbench with its own model of the alignment rules
module tb_aligner;

  import mt_lock_rule_pkg::*;

  localparam int LINKS = 12;
  localparam int OFFSETS = 32;
  localparam int SLOT = 13;
  localparam int WRAP = 3564;
  localparam int MAX_CROSSINGS = 64;
  localparam int MAX_TRIES = 400;
  localparam int MAX_REPORTS = 12;
  // crossings a lock may be held back by payload offsets that qualify on two
  // crossings in a row
  localparam int LOCK_SLACK = 3;

  // plan states of a link after its lock decision
  localparam int ANY = 0;
  localparam int DARK = 1;
  localparam int HOLD = 2;
  localparam int DELIVER = 3;

  // how the search of a copy case starts
  localparam int FROM_RESET = 0;
  localparam int FROM_RESTART = 1;
  localparam int FROM_LOSS = 2;
  localparam int FROM_DROP = 3;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [383:0] s_link_data = '0;
  logic         s_link_strobe = 1'b0;
  logic [64:0]  tok_valid = '0;
  logic         align_restart = 1'b0;
  logic [11:0]  pattern_restart = '0;
  logic [11:0]  cfg_link_enable = '1;
  logic [2:0]   cfg_lock_n = 3'd7;
  logic [2:0]   cfg_loss_n = 3'd7;
  wire  [335:0] cell_code;
  wire  [11:0]  link_deliver;
  wire  [11:0]  link_error;
  wire  [35:0]  link_tag;
  wire  [11:0]  link_locked;
  wire          upset;

  mt_link_aligner dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_link_data(s_link_data),
      .s_link_strobe(s_link_strobe),
      .tok_valid(tok_valid),
      .align_restart(align_restart),
      .cfg_pattern_source('0),
      .cfg_pattern_slip('0),
      .gen_word('0),
      .gen_fail_high('0),
      .gen_fail_low('0),
      .gen_parity_fail('0),
      .gen_predict_fail('0),
      .pattern_restart_link(pattern_restart),
      .cfg_link_enable(cfg_link_enable),
      .cfg_lock_n(cfg_lock_n),
      .cfg_loss_n(cfg_loss_n),
      .cell_code(cell_code),
      .link_deliver(link_deliver),
      .link_error(link_error),
      .link_tag(link_tag),
      .link_locked(link_locked),
      .captured_word(),
      .captured_valid(),
      .captured_parity_fail(),
      .captured_predict_fail(),
      .upset(upset)
  );

  always #5 clk = ~clk;

  // plan of one case
  string       case_name;
  int          case_seed;
  int          case_lock;
  int          case_loss;
  int          crossings;
  logic [31:0] front_word[MAX_CROSSINGS+1][LINKS];
  int          cut[MAX_CROSSINGS][LINKS];
  logic [31:0] link_word[MAX_CROSSINGS][LINKS];
  int          want[MAX_CROSSINGS][LINKS];
  logic [31:0] want_word[MAX_CROSSINGS][LINKS];
  bit          strobe_on[MAX_CROSSINGS];
  bit          restart[MAX_CROSSINGS];
  logic [11:0] stream_restart[MAX_CROSSINGS];
  bit          lone_wanted[LINKS];
  int          alone_offset[LINKS];
  int          alone_beside[LINKS];
  int          alone_from[LINKS];
  int          alone_to[LINKS];
  int          spacing[MAX_CROSSINGS];
  logic [11:0] enable[MAX_CROSSINGS];
  int          lock_n[MAX_CROSSINGS];
  int          loss_n[MAX_CROSSINGS];

  // model results
  bit          model_locked[MAX_CROSSINGS][LINKS];
  bit          model_deliver[MAX_CROSSINGS][LINKS];
  logic [31:0] model_word[MAX_CROSSINGS][LINKS];

  // unit outputs seen at position 4
  logic [11:0]  got_locked[MAX_CROSSINGS];
  logic [11:0]  got_deliver[MAX_CROSSINGS];
  logic [11:0]  got_error[MAX_CROSSINGS];
  logic [335:0] got_cells[MAX_CROSSINGS];
  logic [35:0]  got_tag[MAX_CROSSINGS];

  int errors = 0;
  int case_errors = 0;
  int plan_errors = 0;

  function automatic bit follows(input logic [2:0] tag, input logic [2:0] last);
    return tag == 3'(last + 3'd1) || (tag == 3'd0 && last == 3'd3);
  endfunction

  // Word order is code 0 first, cell order is code 0 lowest.
  function automatic logic [27:0] swap_codes(input logic [27:0] codes);
    return {codes[6:0], codes[13:7], codes[20:14], codes[27:21]};
  endfunction

  task automatic fail(input int n, input int j, input string what);
    errors++;
    case_errors++;
    if (case_errors <= MAX_REPORTS)
      $error("case %s seed %0d crossing %0d link %0d: %s", case_name, case_seed, n, j, what);
  endtask

  // Alignment model

  function automatic void model_link(input int j);
    logic [31:0] prev;
    logic [63:0] window;
    logic [31:0] word[OFFSETS];
    logic [2:0]  last[OFFSETS];
    bit          pass[OFFSETS];
    int          run[OFFSETS];
    bit          locked;
    int          offset;
    int          loss;
    int          quiet;
    int          quiet_by;
    int          leader;
    bit          counted;
    bit          drop;
    bit          cur_valid;
    bit          prev_valid;
    bit          before_valid;

    prev = '0;
    prev_valid = 1'b0;
    before_valid = 1'b0;
    locked = 0;
    offset = 0;
    loss = 0;
    quiet = 0;
    quiet_by = -1;
    for (int k = 0; k < OFFSETS; k++) begin
      last[k] = '0;
      run[k] = 0;
    end

    for (int n = 0; n < crossings; n++) begin
      // Offset 0 reads cur and follows prev. Every other offset reads prev as
      // well and follows the word before it, so all three must be captured.
      // A restart onto a new stream drops the two older words at this
      // crossing's lock decision, so neither it nor the next is counted.
      if (stream_restart[n][j]) begin
        prev_valid = 1'b0;
        before_valid = 1'b0;
      end

      cur_valid = strobe_on[n];
      window = {prev, cur_valid ? link_word[n][j] : 32'd0};
      for (int k = 0; k < OFFSETS; k++) begin
        word[k] = window[k+:32];
        pass[k] = word[k][31] && follows(word[k][30:28], last[k]) && cur_valid && prev_valid &&
            (k == 0 || before_valid);
      end

      if (restart[n] || stream_restart[n][j]) begin
        locked = 0;
        loss = 0;
        quiet = 0;
        for (int k = 0; k < OFFSETS; k++) run[k] = 0;
      end

      // Runs count on every crossing, locked or not, but only a crossing with
      // all three words valid is counted.
      counted = cur_valid && prev_valid && before_valid;
      for (int k = 0; k < OFFSETS; k++) run[k] = counted && pass[k] ? (run[k] < 7 ? run[k] + 1 : 7) : 0;

      if (!locked) begin
        leader = search_step(quiet, quiet_by, run, counted, lock_n[n]);
        if (leader >= 0) begin
          locked = 1;
          offset = leader;
          loss = 0;
        end
      end else begin
        drop = 0;
        if (pass[offset]) begin
          loss = 0;
        end else begin
          loss++;
          if (loss >= loss_n[n]) drop = 1;
        end
        for (int k = 0; k < OFFSETS; k++) if (k != offset && run[k] == 7) drop = 1;
        if (drop) begin
          locked = 0;
          loss = 0;
          for (int k = 0; k < OFFSETS; k++) run[k] = 0;
        end
      end

      model_locked[n][j] = locked;
      model_deliver[n][j] = locked && pass[offset] && enable[n][j];
      model_word[n][j] = word[offset];
      for (int k = 0; k < OFFSETS; k++) last[k] = word[k][30:28];
      prev = window[31:0];
      before_valid = prev_valid;
      prev_valid = cur_valid;
    end
  endfunction

  function automatic bit fits(input int state, input logic [31:0] expected, input bit locked,
                              input bit deliver, input logic [31:0] word);
    case (state)
      DARK: return !locked && !deliver;
      HOLD: return locked && !deliver;
      DELIVER: return locked && deliver && word[30:0] == expected[30:0];
      default: return 1'b1;
    endcase
  endfunction

  // Cut the front end's stream and accept it only if the model follows the plan.
  function automatic bit settled(input int j);
    logic [63:0] pair;
    for (int n = 0; n < crossings; n++) begin
      pair = {front_word[n][j], front_word[n+1][j]} << cut[n][j];
      link_word[n][j] = pair[63:32];
    end
    model_link(j);
    for (int n = 0; n < crossings; n++)
      if (!fits(want[n][j], want_word[n][j], model_locked[n][j], model_deliver[n][j], model_word[n][j]))
        return 1'b0;
    return 1'b1;
  endfunction

  // Offset that alone qualifies at n with all three words valid, or -1
  function automatic int lone_offset(input int j, input int n);
    logic [63:0] window;
    logic [63:0] earlier;
    logic [31:0] word;
    int          found;
    int          count;
    window = {link_word[n-1][j], link_word[n][j]};
    earlier = {link_word[n-2][j], link_word[n-1][j]};
    found = -1;
    count = 0;
    for (int k = 0; k < OFFSETS; k++) begin
      word = window[k+:32];
      if (word[31] && follows(word[30:28], earlier[k+28+:3])) begin
        count++;
        found = k;
      end
    end
    return count == 1 ? found : -1;
  endfunction

  // Whether offset k qualifies at n by marker and tag, its words taken as valid
  function automatic bit qualifies(input int j, input int n, input int k);
    logic [63:0] window;
    logic [63:0] earlier;
    logic [31:0] word;
    window = {link_word[n-1][j], link_word[n][j]};
    earlier = {link_word[n-2][j], link_word[n-1][j]};
    word = window[k+:32];
    return word[31] && follows(word[30:28], earlier[k+28+:3]);
  endfunction

  // No offset but the chosen one, and the one beside it where a plan names
  // it, qualifies on the crossings a plan asks so of
  function automatic bit alone(input int j);
    for (int n = alone_from[j]; n < alone_to[j]; n++)
      for (int k = 0; k < OFFSETS; k++)
        if (k != alone_offset[j] && k != alone_beside[j] && qualifies(j, n, k)) return 1'b0;
    return 1'b1;
  endfunction

  // Stream and plan helpers

  task automatic clear_link(input int j);
    lone_wanted[j] = 1'b0;
    alone_beside[j] = -1;
    alone_to[j] = 0;
    for (int n = 0; n <= MAX_CROSSINGS; n++) front_word[n][j] = '0;
    for (int n = 0; n < MAX_CROSSINGS; n++) begin
      cut[n][j] = 0;
      want[n][j] = ANY;
      want_word[n][j] = '0;
    end
  endtask

  task automatic send(input int j, input int from, input int to, inout int counter);
    for (int n = from; n < to; n++) begin
      front_word[n][j] = {1'b1, 3'(counter % 8), 28'($urandom())};
      counter = (counter + 1) % WRAP;
    end
  endtask

  task automatic send_word(input int j, input int from, input int to, input logic [31:0] word,
                           input bit random);
    for (int n = from; n < to; n++) front_word[n][j] = random ? $urandom() : word;
  endtask

  // sparse payload, so that few other offsets qualify
  task automatic thin_payload(input int j, input int from, input int to);
    for (int n = from; n < to; n++) front_word[n][j][27:0] &= 28'($urandom() & $urandom());
  endtask

  // code of cell 4j = 0x40 | tag << 3 | m
  task automatic count_in_code(input int j, input int from, input int to);
    for (int n = from; n < to; n++) front_word[n][j][27:24] = {1'b1, front_word[n][j][30:28]};
  endtask

  // The copy ends: cell 4j's code loses its top bit
  task automatic end_copy(input int j, input int from, input int to);
    for (int n = from; n < to; n++) front_word[n][j][27] = 1'b0;
  endtask

  // A copy tag that follows neither the copy before nor is followed by the next
  task automatic break_count(input int j, input int n);
    logic [2:0] tag;
    tag = 3'($urandom());
    while (follows(tag, front_word[n-1][j][26:24]) || follows(front_word[n+1][j][26:24], tag) ||
           tag == front_word[n][j][26:24])
      tag++;
    front_word[n][j][26:24] = tag;
  endtask

  task automatic set_cut(input int j, input int from, input int to, input int offset);
    for (int n = from; n < to; n++) cut[n][j] = offset;
  endtask

  task automatic plan_state(input int j, input int from, input int to, input int state);
    for (int n = from; n < to; n++) want[n][j] = state;
  endtask

  task automatic plan_front(input int j, input int from, input int to);
    for (int n = from; n < to; n++) begin
      want[n][j] = DELIVER;
      want_word[n][j] = front_word[n][j];
    end
  endtask

  // The copy four bits below the header takes the top bits of the next word.
  task automatic plan_copy(input int j, input int from, input int to);
    for (int n = from; n < to; n++) begin
      want[n][j] = DELIVER;
      want_word[n][j] = {front_word[n][j][27:0], front_word[n+1][j][31:28]};
    end
  endtask

  // Crossings of a clean search up to and with its lock: the run must reach
  // LOCK_N and three crossings in a row must be quiet, each led by the header.
  function automatic int lock_span();
    return case_lock > 3 ? case_lock : 3;
  endfunction

  // The search that counts from its first crossing locks to the clean words
  // at that crossing plus lock_span() - 1, or a little later where payload
  // offsets qualify on two crossings in a row.
  task automatic plan_relock(input int j, input int from, input int lock);
    plan_state(j, from, lock, DARK);
    plan_state(j, lock, lock + LOCK_SLACK, ANY);
    plan_front(j, lock + LOCK_SLACK, crossings);
  endtask

  // Clean words from first on qualify from first + 1.
  task automatic plan_lock(input int j, input int first);
    plan_relock(j, 0, first + lock_span());
  endtask

  // First counted crossing of a copy case's search. An input link reset on
  // 14, LOSS_N header failures from 12 and a copy that follows beside the
  // lock from 12, reaching run 7 on 18, each end a lock to the header.
  function automatic int search_start(input int kind);
    case (kind)
      FROM_RESTART: return 14;
      FROM_LOSS: return 12 + case_loss;
      FROM_DROP: return 19;
      default: return 2;
    endcase
  endfunction

  // A copy case is dark from reset, or from the crossing that ends the first
  // lock, until the header locks again on the third crossing without the
  // copy (broken + 2).
  task automatic plan_copy_search(input int j, input int kind, input int broken);
    if (kind == FROM_RESET) begin
      plan_state(j, 0, broken + 2, DARK);
    end else begin
      plan_relock(j, 0, lock_span() + 1);
      if (kind == FROM_LOSS) plan_state(j, 12, search_start(kind) - 1, HOLD);
      plan_state(j, kind == FROM_RESTART ? 14 : search_start(kind) - 1, broken + 2, DARK);
    end
    plan_front(j, broken + 2, crossings);
  endtask

  // Headers at offset of a copy case, with the markers of a loss cleared
  task automatic start_copy_link(input int j, input int kind, input int offset, inout int counter);
    set_cut(j, 0, crossings, offset);
    send(j, 0, crossings, counter);
    thin_payload(j, 0, crossings);
    if (kind == FROM_LOSS) for (int n = 12; n < search_start(kind); n++) front_word[n][j][31] = 1'b0;
  endtask

  // The copy breaks on broken, and only the header and the copy may qualify
  // on the three crossings from the miss
  task automatic finish_copy_link(input int j, input int kind, input int offset, input int miss,
                                  input int broken);
    end_copy(j, broken, crossings);
    alone_offset[j] = offset;
    alone_beside[j] = offset - 4;
    alone_from[j] = miss;
    alone_to[j] = miss + 3;
    plan_copy_search(j, kind, broken);
  endtask

  // Stimulus of each case

  task automatic build_link(input int id, input int sub, input int j);
    int          first;
    int          counter;
    int          offset;
    int          shift;
    int          second;
    int          index;
    int          search;
    int          start;
    int          error;
    int          broken;
    int          lock;
    int          kind;
    int          miss;
    int          gap;
    logic [31:0] word;

    clear_link(j);
    counter = $urandom_range(0, WRAP - 1);
    offset = $urandom_range(0, OFFSETS - 1);
    set_cut(j, 0, crossings, offset);

    case (id)
      // lock at every offset, half of the links through the counter wrap
      1: begin
        first = $urandom_range(3, 9);
        if (j % 2 == 0) counter = WRAP - $urandom_range(1, case_lock + 3);
        if (j % 2 == 1 && case_lock > 1) send_word(j, 2, first, '0, 1'b1);
        send(j, first, crossings, counter);
        set_cut(j, 0, crossings, (LINKS * sub + j) % OFFSETS);
        plan_lock(j, first);
      end

      // steady words
      2: begin
        case (j)
          0: word = {1'b1, 3'd0, {4{7'h01}}};
          1: word = {1'b0, 3'd0, {4{7'h01}}};
          2: word = '1;
          3: word = '0;
          default: word = $urandom() | (j % 2 == 0 ? 32'h8000_0000 : 32'h0);
        endcase
        send_word(j, 2, crossings, word, 1'b0);
        plan_state(j, 0, crossings, DARK);
      end

      // A second header sequence in the codes, shift bits lower, follows like
      // the header and ties its run on every crossing, so the link never locks.
      3: begin
        offset = $urandom_range(4, OFFSETS - 1);
        shift = $urandom_range(4, offset < 28 ? offset : 28);
        first = $urandom_range(3, 6);
        do counter = $urandom_range(0, 3000); while (counter % 8 == 1);
        do second = $urandom_range(0, 7); while (3'(second + first) == 3'd1);
        send(j, first, crossings, counter);
        for (int n = first; n < crossings; n++) begin
          front_word[n][j][31-shift] = 1'b1;
          front_word[n][j][30-shift-:3] = 3'(second + n);
        end
        set_cut(j, 0, crossings, offset);
        plan_state(j, 0, crossings, DARK);
      end

      // dead from 20 to 27, half of them back at a new offset
      4: begin
        send(j, 3, crossings, counter);
        if (j < 6) begin
          send_word(j, 20, 28, '0, 1'b0);
          if (j >= 3) set_cut(j, 27, crossings, $urandom_range(0, OFFSETS - 1));
        end
        plan_lock(j, 3);
        if (j < 6) begin
          plan_state(j, 20, 20 + case_loss - 1, HOLD);
          plan_state(j, 20 + case_loss - 1, 28, DARK);
          plan_state(j, 28, 28 + lock_span() + LOCK_SLACK, ANY);
        end
      end

      // A bad tag also fails the next crossing, which follows it. A lock lost
      // on 21 searches again from 22.
      5: begin
        send(j, 3, crossings, counter);
        if (j < 4) front_word[20][j][31] = 1'b0;
        else if (j < 8) front_word[20][j][30:28] = front_word[20][j][30:28] + 3'd3;
        plan_lock(j, 3);
        if (j < 4) begin
          plan_state(j, 20, 21, HOLD);
        end else if (j < 8 && case_loss > 2) begin
          plan_state(j, 20, 22, HOLD);
        end else if (j < 8) begin
          plan_state(j, 20, 21, HOLD);
          plan_state(j, 21, 21 + lock_span(), DARK);
        end
      end

      // counter jumps to 0 at 20 from a tag of 5
      6: begin
        if (j < 6) begin
          counter = 8 * $urandom_range(10, 400) + 5 - 16;
          send(j, 3, 20, counter);
        end else begin
          counter = 8 * $urandom_range(10, 400) + 5 - 2;
          send(j, 17, 20, counter);
        end
        counter = 0;
        send(j, 20, crossings, counter);
        if (j < 6) begin
          plan_lock(j, 3);
          plan_state(j, 20, 21, HOLD);
        end else begin
          plan_relock(j, 0, 20 + lock_span());
        end
      end

      // Restart at 20, which is the first crossing of the new search, links
      // 10 and 11 still searching then
      7: begin
        if (j < 10) begin
          send(j, 3, crossings, counter);
          plan_lock(j, 3);
          plan_relock(j, 20, 20 + lock_span() - 1);
        end else begin
          counter = 8 * $urandom_range(10, 400) + 4;
          send(j, 18, crossings, counter);
          plan_relock(j, 0, 20 + lock_span() - 1);
        end
      end

      // link 3 enabled at 30, link 7 disabled at 30, link 9 never enabled
      8: begin
        first = j == 9 ? 10 : 3;
        send(j, first, crossings, counter);
        plan_lock(j, first);
        if (j == 3) plan_state(j, first + lock_span() + LOCK_SLACK, 30, HOLD);
        if (j == 7) plan_state(j, 30, crossings, HOLD);
        if (j == 9) plan_state(j, first + lock_span() + LOCK_SLACK, crossings, HOLD);
      end

      // no strobe at 20, offsets below 4 and above
      9: begin
        send(j, 3, crossings, counter);
        set_cut(j, 0, crossings, 5 * j % OFFSETS);
        plan_lock(j, 3);
        plan_state(j, 20, 21, HOLD);
        plan_state(j, 21, 23, ANY);
      end

      // From the first token after reset, steady marker and tag 1 on links 0
      // to 5 and clean words on the others, each at offset 0 on its first link.
      // The search counts from the third token, at offset 0 as at the others.
      11: begin
        if (j % 6 == 0) set_cut(j, 0, crossings, 0);
        if (j < 6) begin
          send_word(j, 0, crossings, {1'b1, 3'd1, 28'($urandom())}, 1'b0);
          plan_state(j, 0, crossings, DARK);
        end else begin
          send(j, 0, crossings, counter);
          plan_relock(j, 0, 2 + lock_span() - 1);
        end
      end

      // No strobe at 20: steady marker and tag 1 on links 0 to 3, locked links
      // on 4 to 7, and clean words from 20 on links 8 to 11, whose search
      // counts from 23 at every offset
      12: begin
        if (j % 4 == 0) set_cut(j, 0, crossings, 0);
        if (j < 4) begin
          send_word(j, 0, crossings, {1'b1, 3'd1, 28'($urandom())}, 1'b0);
          plan_state(j, 0, crossings, DARK);
        end else if (j < 8) begin
          send(j, 3, crossings, counter);
          plan_lock(j, 3);
          plan_state(j, 20, (j == 4) ? 22 : 23, HOLD);
        end else begin
          send(j, 20, crossings, counter);
          plan_relock(j, 0, 23 + lock_span() - 1);
        end
      end

      // Cell 4j's code is 0x40 | tag << 3 | m, a copy of the header four bits
      // lower that follows like it, at boundaries 4 to 31 over the three
      // groups of sub. Link 11 is disabled.
      13: begin
        offset = 4 + (j - 2 + 12 * (sub % 3) + 28) % 28;
        first = $urandom_range(3, 6);
        do counter = $urandom_range(0, WRAP - 1); while (counter % 8 == 1);
        send(j, first, crossings, counter);
        count_in_code(j, first, crossings);
        set_cut(j, 0, crossings, offset);
        plan_state(j, 0, crossings, DARK);
      end

      // The same copy, whose tag fails to follow on one crossing, late on the
      // even links and right after the first qualifying crossing on the odd
      // ones. The copy fails on that crossing and the next, so the header
      // leads alone on these two and the one after, and locks there once its
      // run has reached LOCK_N. The copy follows again and drops the lock on
      // its seventh crossing.
      14: begin
        offset = 4 + (j - 2 + 12 * (sub % 3) + 28) % 28;
        first = $urandom_range(3, 6);
        do counter = $urandom_range(0, WRAP - 1); while (counter % 8 == 1);
        send(j, first, crossings, counter);
        count_in_code(j, first, crossings);
        set_cut(j, 0, crossings, offset);
        second = j % 2 == 0 ? $urandom_range(18, 22) : first + 2;
        break_count(j, second);
        plan_state(j, 0, crossings, DARK);
        if (second + 2 - first >= case_lock) plan_front(j, second + 2, second + 8);
      end

      // From the first token after reset the header sits at boundary 4 and
      // the copy at offset 0 follows on crossing 1 only. The search counts
      // from crossing 2, so the copy never wins.
      15: begin
        send(j, 0, crossings, counter);
        count_in_code(j, 0, 2);
        for (int n = 2; n < crossings; n++) front_word[n][j][27] = 1'b0;
        set_cut(j, 0, crossings, 4);
        plan_relock(j, 0, 2 + lock_span() - 1);
      end

      // Below boundary 4 the same copy is read as the word at offset 28 + k
      // one crossing later. It starts to qualify a crossing after the header
      // and has a run of 2 from the header's third crossing on, so only two
      // crossings are quiet and the link never locks.
      16: begin
        offset = j % 4;
        first = $urandom_range(3, 6);
        do counter = $urandom_range(0, WRAP - 1); while (counter % 8 == 1);
        send(j, first, crossings, counter);
        count_in_code(j, first, crossings);
        set_cut(j, 0, crossings, offset);
        plan_state(j, 0, crossings, DARK);
      end

      // Links 0 to 7 restart onto a new stream at 20. That crossing is not
      // counted and 21 lacks its oldest word, so the search counts from 22.
      // Links 0 to 3 were locked and carry on at the same offset, 4 and 5
      // were searching the same headers, and 6 and 7 move to a new offset and
      // counter. Links 8 and 9 search like 4 and 5 without the restart, 10
      // and 11 stay locked. One offset alone qualifies at 20 on links 0 to 5,
      // 8 and 9, so a search that counted it and 21 would lock them early.
      17: begin
        first = case_lock > 1 ? 18 : 19;
        lone_wanted[j] = j < 6 || j == 8 || j == 9;
        if (j < 4 || j >= 10) begin
          send(j, 3, crossings, counter);
        end else if (j < 6 || j >= 8) begin
          send(j, first, crossings, counter);
        end else begin
          send(j, 3, 20, counter);
          counter = $urandom_range(0, WRAP - 1);
          send(j, 20, crossings, counter);
          set_cut(j, 20, crossings, (offset + $urandom_range(1, OFFSETS - 1)) % OFFSETS);
        end
        thin_payload(j, 16, 28);

        if (lone_wanted[j] && j >= 4) plan_state(j, 0, crossings, DARK);
        else plan_lock(j, 3);
        if (j < 8) begin
          plan_state(j, 20, 21 + lock_span(), DARK);
          plan_front(j, 21 + lock_span(), crossings);
        end else if (j < 10) begin
          plan_front(j, first + lock_span(), crossings);
        end
      end

      // The copy of case 13 with one header bit error at search position 0
      // to 8. The search starts at reset, at an input link reset on 12 after
      // a lock, or after LOSS_N failures of the locked header from 12, and
      // the copy starts with it. The header's run is below 2 on the error's
      // crossing and the next only, so no three crossings in a row are quiet
      // while both follow. Two crossings after the copy ends the link locks
      // to the header.
      18: begin
        index = j + LINKS * (sub % 3);
        offset = 4 + index % 28;
        set_cut(j, 0, crossings, offset);
        send(j, 0, crossings, counter);
        case (sub / 9)
          0: search = 2;
          1: search = 12;
          default: begin
            search = 12 + case_loss;
            for (int n = 12; n < search; n++) front_word[n][j][31] = 1'b0;
          end
        endcase
        count_in_code(j, search - 1, crossings);
        error = search + index % 9;
        front_word[error][j][31] = 1'b0;
        broken = error + 8;
        end_copy(j, broken, crossings);

        if (sub / 9 == 0) begin
          plan_state(j, 0, broken + 2, DARK);
        end else begin
          plan_relock(j, 0, lock_span() + 1);
          plan_state(j, 12, search - 1, HOLD);
          plan_state(j, sub / 9 == 1 ? 12 : search - 1, broken + 2, DARK);
        end
        plan_front(j, broken + 2, crossings);
      end

      // The copy follows from reset, and the header qualifies from 9 to 12 on,
      // its markers clear before. The copy locks alone, and the header's
      // seventh crossing drops it. Once the copy ends the link locks to the
      // header.
      19: begin
        index = j + LINKS * (sub % 3);
        offset = 4 + index % 28;
        start = 9 + index % 4;
        broken = start + 14;
        set_cut(j, 0, crossings, offset);
        send(j, 0, crossings, counter);
        count_in_code(j, 0, crossings);
        for (int n = 0; n < start; n++) front_word[n][j][31] = 1'b0;
        end_copy(j, broken, crossings);
        plan_state(j, 0, crossings, DARK);
        plan_copy(j, lock_span() + 1, start + 6);
        plan_front(j, broken + 2, crossings);
      end

      // A locked header, beside which the copy qualifies from 11 to 15. The
      // copy's seventh crossing drops the lock, which comes back to the
      // header once the copy ends.
      20: begin
        index = j + LINKS * (sub % 3);
        offset = 4 + index % 28;
        start = 11 + index % 5;
        broken = start + 14;
        set_cut(j, 0, crossings, offset);
        send(j, 0, crossings, counter);
        count_in_code(j, start - 1, crossings);
        front_word[start-1][j][27] = 1'b0;
        end_copy(j, broken, crossings);
        plan_relock(j, 0, lock_span() + 1);
        plan_state(j, start + 6, broken + 2, DARK);
      end

      // Two header failures one or two crossings apart beside the copy, which
      // qualifies from 2. The copy then leads on three quiet crossings in a
      // row, ending on the second failure or, when the failures are adjacent,
      // on the crossing after it. The link locks to the copy there if its run
      // has reached LOCK_N, and the header's seventh crossing drops it.
      21: begin
        index = j + LINKS * (sub % 3);
        offset = 4 + index % 28;
        error = 2 + index % 9;
        second = error + 1 + index / 9 % 2;
        set_cut(j, 0, crossings, offset);
        send(j, 0, crossings, counter);
        count_in_code(j, 0, crossings);
        front_word[error][j][31] = 1'b0;
        front_word[second][j][31] = 1'b0;
        lock = second == error + 1 ? second + 1 : second;
        plan_state(j, 0, crossings, DARK);
        if ((lock - 1 < 7 ? lock - 1 : 7) >= case_lock) plan_copy(j, lock, second + 7);
      end

      // Clean headers with no other offset qualifying lock on c0 + lock_span()
      // + 1, c0 being the first valid word: links 0 to 3 from reset and 4 to
      // 7 after a restart onto a new stream on 16. Links 8 to 11 carry zero
      // words before headers from 3 to 6, and lock as if c0 were one crossing
      // before the first header. With sub 7 on, a missing strobe on 12 makes
      // 13 the first valid word, and headers run from 10 to 12 on links 0 to
      // 5 and from 13 on the others.
      22: begin
        if (sub >= 7) begin
          start = j < 6 ? 10 + j % 3 : 13;
          search = 15;
          lock = 13 + lock_span() + 1;
        end else if (j < 4) begin
          start = 0;
          search = 2;
          lock = lock_span() + 1;
        end else if (j < 8) begin
          start = 0;
          search = 18;
          lock = 16 + lock_span() + 1;
        end else begin
          start = $urandom_range(3, 6);
          while (counter % 8 == 1) counter = $urandom_range(0, WRAP - 1);
          search = 2;
          lock = start + lock_span();
        end
        send(j, start, crossings, counter);
        thin_payload(j, 0, crossings);
        alone_offset[j] = offset;
        alone_from[j] = search;
        alone_to[j] = lock + 1;
        if (sub < 7 && j >= 4 && j < 8) begin
          plan_relock(j, 0, lock_span() + 1);
          plan_state(j, 16, lock, DARK);
        end else begin
          plan_state(j, 0, lock, DARK);
        end
        plan_front(j, lock, crossings);
      end

      // Clean headers at one offset from c0, the first valid word. c0 is 0 on
      // even subs, and 13 on odd ones after a missing strobe on 12, where
      // links 0 to 5 carry headers from 10 already. The search counts from
      // c0 + 2, and links 8 to 11 lock on c0 + lock_span() + 1, which is
      // c0 + 4 up to LOCK_N 3. Links 0 to 7 restart onto a new stream on
      // c0 + 4 that carries on the same headers. That crossing is not counted
      // and the next lacks its oldest word, so they lock as if c0 were c0 + 4.
      // No other offset qualifies from c0 + 2 up to their lock.
      23: begin
        first = sub % 2 == 0 ? 0 : 13;
        start = first == 0 || j >= 6 ? first : 10;
        lock = first + lock_span() + 1;
        if (j < 8) lock += 4;
        set_cut(j, 0, crossings, (j + 20 * sub) % OFFSETS);
        send(j, start, crossings, counter);
        thin_payload(j, 0, crossings);
        alone_offset[j] = cut[0][j];
        alone_from[j] = first + 2;
        alone_to[j] = first + lock_span() + 6;
        plan_state(j, 0, lock, DARK);
        plan_front(j, lock, crossings);
      end

      // The copy of case 24 misses crossing x, where cell 4j's code is below
      // 64, and the header fails once, one crossing after x on links 0, 1, 4,
      // 5, 8 and 9 and two crossings after it on the others. The copy follows
      // from reset, or from 12 beside the lock, and sub / 4 picks how the
      // search starts. x is the first counted crossing of the search on the
      // even links and 7 to 9 crossings into it on the odd ones, where both
      // runs are 7. The header leads the quiet crossings before its failure
      // and the copy the two from the failure on, so neither leads three in a
      // row. No other offset qualifies from x to x + 2, so a quiet count that
      // carried over to a new leader would lock to the copy. The copy follows
      // again until x + 8 and the link locks to the header two crossings
      // after it ends.
      24: begin
        kind = sub / 4;
        offset = 4 + (j + LINKS * (sub % 4) + 7 * kind) % 28;
        search = search_start(kind);
        start_copy_link(j, kind, offset, counter);
        if (kind == FROM_RESET) begin
          count_in_code(j, 0, crossings);
        end else begin
          count_in_code(j, 11, crossings);
          front_word[11][j][27] = 1'b0;
        end

        miss = j % 2 == 0 ? search : search + 7 + j / 4;
        gap = 1 + j / 2 % 2;
        front_word[miss][j][27] = 1'b0;
        front_word[miss+gap][j][31] = 1'b0;
        finish_copy_link(j, kind, offset, miss, miss + 8);
      end

      // The copy is not there before the search, first follows on its second
      // counted crossing, and the header fails on the third. The search
      // starts as in case 24, but never at a drop. The header leads the first
      // two crossings and the copy the next two, with no other offset
      // qualifying on the first three, so the link stays dark until two
      // crossings after the copy ends.
      25: begin
        kind = sub / 4;
        offset = 4 + (j + LINKS * (sub % 4) + 7 * kind) % 28;
        search = search_start(kind);
        start_copy_link(j, kind, offset, counter);
        count_in_code(j, search, crossings);
        front_word[search][j][27] = 1'b0;
        front_word[search+2][j][31] = 1'b0;
        finish_copy_link(j, kind, offset, search, search + 10);
      end

      // link 5 dead and link 8 slipping one bit from 20 on
      default: begin
        send(j, 3, crossings, counter);
        if (j == 5) send_word(j, 20, crossings, '0, 1'b0);
        if (j == 8) set_cut(j, 20, crossings, offset < OFFSETS - 1 ? offset + 1 : offset - 1);
        plan_lock(j, 3);
        if (j == 5) begin
          plan_state(j, 20, 20 + case_loss - 1, HOLD);
          plan_state(j, 20 + case_loss - 1, crossings, DARK);
        end
        if (j == 8) plan_state(j, 20, 34, ANY);
      end
    endcase
  endtask

  // Drive and check

  task automatic check_outputs(input int n, input int position);
    logic [27:0] cells;
    logic [2:0]  tag;
    bit          error;

    if (position == 4) begin
      got_locked[n] = link_locked;
      got_deliver[n] = link_deliver;
      got_error[n] = link_error;
      got_cells[n] = cell_code;
      got_tag[n] = link_tag;
    end

    for (int j = 0; j < LINKS; j++) begin
      cells = model_deliver[n][j] ? swap_codes(model_word[n][j][27:0]) : '0;
      tag = model_word[n][j][30:28];
      error = enable[n][j] && !model_deliver[n][j];
      if (cell_code[28*j+:28] !== cells)
        fail(n, j, $sformatf("position %0d cells expected %h got %h", position, cells, cell_code[28*j+:28]));
      if (link_deliver[j] !== model_deliver[n][j])
        fail(n, j, $sformatf("position %0d deliver expected %b got %b", position, model_deliver[n][j],
                             link_deliver[j]));
      if (link_error[j] !== error)
        fail(n, j, $sformatf("position %0d error expected %b got %b", position, error, link_error[j]));
      if (model_deliver[n][j] && link_tag[3*j+:3] !== tag)
        fail(n, j, $sformatf("position %0d tag expected %0d got %0d", position, tag, link_tag[3*j+:3]));
      if (position <= 14 && link_locked[j] !== model_locked[n][j])
        fail(n, j, $sformatf("position %0d locked expected %b got %b", position, model_locked[n][j],
                             link_locked[j]));
    end
    if (upset !== 1'b0) fail(n, 0, $sformatf("position %0d upset %b", position, upset));
  endtask

  // Tokens run at position 0 in their strobe cycle, cfg changes at position 2.
  task automatic run_plan();
    int start[MAX_CROSSINGS];
    int position;

    rst_n = 1'b0;
    tok_valid = '0;
    s_link_strobe = 1'b0;
    align_restart = 1'b0;
    pattern_restart = '0;
    cfg_link_enable = enable[0];
    cfg_lock_n = 3'(lock_n[0]);
    cfg_loss_n = 3'(loss_n[0]);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    start[0] = 3;
    for (int n = 1; n < crossings; n++) start[n] = start[n-1] + spacing[n-1];

    for (int cycle = 0; cycle <= start[crossings-1] + 16; cycle++) begin
      @(posedge clk);
      #1;
      tok_valid = {tok_valid[63:0], 1'b0};
      s_link_strobe = 1'b0;
      align_restart = 1'b0;
      pattern_restart = '0;
      for (int j = 0; j < LINKS; j++) s_link_data[32*j+:32] = $urandom();
      for (int n = 0; n < crossings; n++) begin
        if (cycle == start[n]) begin
          tok_valid[0] = 1'b1;
          s_link_strobe = strobe_on[n];
          if (strobe_on[n]) for (int j = 0; j < LINKS; j++) s_link_data[32*j+:32] = link_word[n][j];
        end
        if (cycle == start[n] + 2) begin
          align_restart = restart[n];
          pattern_restart = stream_restart[n];
          cfg_link_enable = enable[n];
          cfg_lock_n = 3'(lock_n[n]);
          cfg_loss_n = 3'(loss_n[n]);
        end
      end

      @(negedge clk);
      for (int n = 0; n < crossings; n++) begin
        position = cycle - start[n];
        if (position >= 4 && position <= 16) check_outputs(n, position);
      end
    end
  endtask

  // Scenario check of the unit's outputs against the plan table
  task automatic check_plan();
    logic [31:0] word;
    bit          error;
    for (int n = 0; n < crossings; n++)
      for (int j = 0; j < LINKS; j++) begin
        if (want[n][j] == ANY) continue;
        word = {1'b1, got_tag[n][3*j+:3], swap_codes(got_cells[n][28*j+:28])};
        error = want[n][j] != DELIVER && enable[n][j];
        if (!fits(want[n][j], want_word[n][j], got_locked[n][j], got_deliver[n][j], word) ||
            got_error[n][j] !== error || (want[n][j] != DELIVER && got_cells[n][28*j+:28] !== '0)) begin
          // Plan failures are reported apart from the model's, which come first.
          errors++;
          case_errors++;
          plan_errors++;
          if (plan_errors <= MAX_REPORTS)
            $error("case %s seed %0d crossing %0d link %0d: plan %0d word %h, got locked %b deliver %b error %b word %h",
                   case_name, case_seed, n, j, want[n][j], want_word[n][j], got_locked[n][j], got_deliver[n][j],
                   got_error[n][j], word);
        end
      end
  endtask

  task automatic run_case(input int id, input int sub, input string name, input int lock,
                          input int loss, input int count);
    bit done;
    int tries;

    case_name = name;
    case_seed = 100 * id + sub;
    case_lock = lock;
    case_loss = loss;
    crossings = count;
    case_errors = 0;
    plan_errors = 0;
    void'($urandom(case_seed));

    // The first crossing runs under LOCK_N 7 except in the cases after reset,
    // which check that the words of the reset never qualify.
    for (int n = 0; n < MAX_CROSSINGS; n++) begin
      strobe_on[n] = 1'b1;
      restart[n] = 1'b0;
      stream_restart[n] = '0;
      spacing[n] = $urandom_range(0, 5) == 0 ? $urandom_range(SLOT + 1, SLOT + 7) : SLOT;
      enable[n] = '1;
      lock_n[n] = (n == 0 && id != 11 && id != 15) || (n < 3 && id == 12) ? 7 : lock;
      loss_n[n] = n == 0 ? 7 : loss;
    end
    if (id == 7) restart[20] = 1'b1;
    if (id == 17) stream_restart[20] = 12'h0ff;
    if (id == 8) for (int n = 0; n < MAX_CROSSINGS; n++) enable[n] = n < 30 ? 12'hdf7 : 12'hd7f;
    if (id == 9 || id == 12) strobe_on[20] = 1'b0;
    if (id == 13) for (int n = 0; n < MAX_CROSSINGS; n++) enable[n] = 12'h7ff;
    if (id == 18 && sub / 9 == 1) restart[12] = 1'b1;
    if (id == 22 && sub < 7) stream_restart[16] = 12'h0f0;
    if (id == 22 && sub >= 7) strobe_on[12] = 1'b0;
    if (id == 23) stream_restart[sub % 2 == 0 ? 4 : 17] = 12'h0ff;
    if (id == 23 && sub % 2 == 1) strobe_on[12] = 1'b0;
    if ((id == 24 || id == 25) && sub / 4 == FROM_RESTART) restart[14] = 1'b1;

    for (int j = 0; j < LINKS; j++) begin
      done = 1'b0;
      tries = 0;
      while (!done) begin
        build_link(id, sub, j);
        done = settled(j) && (!lone_wanted[j] || lone_offset(j, 20) >= 0) && alone(j);
        tries++;
        if (!done && tries == MAX_TRIES) $fatal(1, "case %s link %0d: no stimulus fits the plan", name, j);
      end
    end

    run_plan();
    check_plan();
    $display("case %s seed %0d done, %0d errors, %0d of them against the plan", name, case_seed,
             case_errors, plan_errors);
  endtask

  initial begin
    run_case(1, 0, "lock", 1, 3, 36);
    run_case(1, 1, "lock", 3, 3, 36);
    run_case(1, 2, "lock", 7, 3, 36);
    run_case(2, 0, "steady", 2, 2, 50);
    run_case(3, 0, "two_offsets", 3, 3, 30);
    run_case(4, 0, "loss", 2, 2, 44);
    run_case(4, 1, "loss", 2, 4, 44);
    run_case(5, 0, "bad_header", 2, 3, 32);
    run_case(5, 1, "bad_header", 2, 2, 32);
    run_case(6, 0, "crossing_reset", 4, 2, 40);
    run_case(7, 0, "restart", 3, 3, 36);
    run_case(8, 0, "disabled", 2, 2, 40);
    run_case(17, 0, "stream_restart", 1, 3, 36);
    run_case(17, 1, "stream_restart", 3, 3, 36);
    run_case(9, 0, "no_strobe", 2, 7, 32);
    run_case(10, 0, "isolation", 3, 3, 44);
    run_case(11, 0, "steady_after_reset", 1, 3, 40);
    run_case(11, 1, "steady_after_reset", 2, 3, 40);
    run_case(12, 0, "steady_no_strobe", 1, 7, 44);
    run_case(12, 1, "steady_no_strobe", 2, 7, 44);
    for (int sub = 0; sub < 9; sub++) begin
      run_case(13, sub, "counting_copy", sub < 3 ? 1 : sub < 6 ? 3 : 7, 4, 40);
      run_case(14, sub, "copy_breaks", sub < 3 ? 1 : sub < 6 ? 3 : 7, 4, 40);
    end
    run_case(16, 0, "late_copy", 1, 4, 40);
    run_case(16, 1, "late_copy", 3, 4, 40);
    run_case(16, 2, "late_copy", 7, 4, 40);
    run_case(15, 0, "copy_after_reset", 1, 4, 30);
    run_case(15, 1, "copy_after_reset", 1, 4, 30);
    run_case(15, 2, "copy_after_reset", 2, 4, 30);
    for (int sub = 0; sub < 27; sub++)
      run_case(18, sub, "copy_bit_error", sub % 9 < 3 ? 1 : sub % 9 < 6 ? 3 : 7,
               sub < 18 ? 4 : 2 + sub % 3, 40);
    for (int sub = 0; sub < 9; sub++) begin
      run_case(19, sub, "copy_before_headers", sub < 3 ? 1 : sub < 6 ? 3 : 7, 4, 36);
      run_case(20, sub, "copy_beside_lock", sub < 3 ? 1 : sub < 6 ? 3 : 7, 4, 36);
      run_case(21, sub, "header_fails_twice", sub < 3 ? 1 : sub < 6 ? 3 : 7, 4, 30);
    end
    for (int sub = 0; sub < 14; sub++) run_case(22, sub, "lock_bound", sub % 7 + 1, 4, 36);
    for (int sub = 0; sub < 8; sub++)
      run_case(23, sub, "restart_before_lock", sub < 2 ? 3 : sub < 4 ? 1 : sub < 6 ? 2 : 7, 4, 36);
    // LOCK_N 1 to 3, then 4 to 7 by the search start
    for (int sub = 0; sub < 16; sub++)
      run_case(24, sub, "copy_misses_once", sub % 4 < 3 ? sub % 4 + 1 : 4 + sub / 4,
               sub / 4 == FROM_LOSS ? 2 + sub % 3 : 4, 44);
    for (int sub = 0; sub < 12; sub++)
      run_case(25, sub, "copy_starts_late", sub % 4 < 3 ? sub % 4 + 1 : 4 + sub / 4,
               sub / 4 == FROM_LOSS ? 2 + sub % 3 : 4, 40);

    if (errors != 0) $fatal(1, "FAIL tb_aligner: %0d errors", errors);
    $display("PASS tb_aligner");
    $finish;
  end

endmodule
