// Header copies in the payload that follow like the header, included inside mt_conc_tests

    localparam int COPY_HORIZON = 40000;
    localparam int LOCK_READ_DELAY = 6;

    // Lock rule, run on the words the block captures

    typedef struct {
      int              crossing;
      bit [11:0]       counted;
      bit [11:0]       locked;
      bit [11:0]       delivers;
      bit [11:0][31:0] qualify;
      bit [11:0][27:0] cells;
      bit              link_error;
      int              mismatches;
    } rule_token_t;

    typedef struct {
      longint    target;
      int        lock_n;
      int        loss_n;
      bit [11:0] enable;
    } align_era_t;

    typedef struct {
      longint    target;
      bit [11:0] source;
      int        length;
      int        slip;
      bit        header;
    } pattern_era_t;

    bit [31:0]    rule_word [12][3];
    bit           rule_valid [12][3];
    bit           rule_locked [12];
    int           rule_offset [12];
    int           rule_loss [12];
    int           rule_quiet [12];
    int           rule_quiet_by [12];
    int           rule_run [12][32];
    int           rule_mismatches = 0;
    int           rule_tag_offset = 0;
    rule_token_t  rule_tokens [longint];
    align_era_t   align_eras [$];
    pattern_era_t pattern_eras [$];

    // Stored words of the one link the tests put on the generator
    int           stored_link = -1;
    bit [31:0]    stored_word [16];

    // Header markers cleared, by period
    bit [11:0]    marker_cleared [longint];

    // Claims on each link: from a period on, the link gives zero cells with
    // the flag (held), or it searches and must lock to `leader` on the first
    // crossing that ends three quiet ones led by it, with its run at LOCK_N,
    // and from then on give the cells sent, or those of its copy. A random
    // offset that follows seven times beside the lock ends the claim, since
    // the lock drops there.
    typedef enum int {
      CLAIM_FREE,
      CLAIM_HELD,
      CLAIM_SENT,
      CLAIM_COPY,
      CLAIM_LOCK
    } claim_kind_e;

    typedef struct {
      longint      from;
      claim_kind_e kind;
      int          leader;
      longint      search_start;
      int          run_from;
      bit          copy_cells;
      longint      locked_at;
      int          failures;
      int          first_failure;
    } claim_t;

    claim_t      claims [12][$];
    mt_tb_config copy_reset_layout;
    mt_tb_config copy_layout;
    longint      copy_layout_from = -1;
    bit          copy_watched = 1'b0;
    int          copy_frames = 0;
    int          copy_cell_frames = 0;
    int          rule_words_checked = 0;
    int          held_words = 0;
    int          sent_words = 0;
    int          copy_words = 0;
    int          locks_claimed = 0;
    int          locks_seen = 0;
    int          lock_reads = 0;
    int          claims_ended = 0;
    int          rule_failures = 0;
    int          rule_first_failure = -1;
    string       read_failures [$];

    function bit tag_follows(bit [2:0] tag, bit [2:0] previous);
      return tag == previous + 3'd1 || (tag == 3'd0 && previous == 3'd3);
    endfunction

    function bit [31:0] qualify_words(bit [31:0] cur, bit [31:0] prev, bit [31:0] prev2, bit cur_valid,
                                      bit prev_valid, bit prev2_valid);
      bit [63:0] now;
      bit [63:0] older;
      bit [31:0] word;
      bit [31:0] earlier;
      bit [31:0] result;
      now = {prev, cur};
      older = {prev2, prev};
      result = '0;
      for (int k = 0; k < 32; k++) begin
        if (!cur_valid || !prev_valid || (k > 0 && !prev2_valid)) continue;
        word = now[k+:32];
        earlier = older[k+:32];
        result[k] = word[31] && tag_follows(word[30:28], earlier[30:28]);
      end
      return result;
    endfunction

    function int align_index(longint period);
      int at;
      at = 0;
      foreach (align_eras[i]) if (align_eras[i].target <= period) at = i;
      return at;
    endfunction

    function int pattern_index(longint period);
      int at;
      at = 0;
      foreach (pattern_eras[i]) if (pattern_eras[i].target <= period) at = i;
      return at;
    endfunction

    function void align_era(longint target, mt_tb_config settings);
      align_era_t era;
      era.target = target;
      era.lock_n = settings.lock_n;
      era.loss_n = settings.loss_n;
      era.enable = settings.link_enable;
      align_eras.push_back(era);
    endfunction

    function void pattern_era(longint target, bit [11:0] source, int length, int slip, bit header = 1'b1);
      pattern_era_t era;
      era.target = target;
      era.source = source;
      era.length = length;
      era.slip = slip;
      era.header = header;
      pattern_eras.push_back(era);
    endfunction

    // Word of the stored link staged for a period. A slot that does not own
    // the memory stages zero words, flagged.
    function bit [31:0] staged_word(longint period, int crossing, output bit flagged);
      pattern_era_t era;
      bit [31:0]    word;
      era = pattern_eras[pattern_index(period - 2)];
      flagged = era.source == '0;
      if (flagged) return '0;
      word = stored_word[crossing % (1 << era.length)];
      if (era.header) word[31:28] = {1'b1, 3'(crossing % 8)};
      return word;
    endfunction

    function bit pattern_selects(int link, longint period);
      return link == stored_link && pattern_eras[pattern_index(period - 1)].source[link];
    endfunction

    function bit [31:0] generated_capture(longint period, int crossing);
      bit [63:0] both;
      bit        flagged;
      int        slip;
      slip = pattern_eras[pattern_index(period - 1)].slip;
      both[63:32] = staged_word(period, crossing, flagged);
      both[31:0] = staged_word(period + 1, (crossing + 1) % CROSSINGS, flagged);
      return both[63-slip-:32];
    endfunction

    function bit pattern_restarts(int link, longint period);
      int at;
      at = pattern_index(period - 1);
      if (at == 0 || pattern_eras[at].target != period - 1) return 1'b0;
      if (pattern_eras[at].source[link] != pattern_eras[at-1].source[link]) return 1'b1;
      return pattern_eras[at].source[link] && pattern_eras[at].slip != pattern_eras[at-1].slip;
    endfunction

    // A generated link does not deliver an aligned word that takes a bit of a flagged word
    function bit generated_flagged(longint period, int crossing, int offset);
      bit flagged;
      bit earlier_flagged;
      bit later_flagged;
      int slip;
      slip = pattern_eras[pattern_index(period - 1)].slip;
      void'(staged_word(period, crossing, flagged));
      void'(staged_word(period - 1, (crossing + CROSSINGS - 1) % CROSSINGS, earlier_flagged));
      void'(staged_word(period + 1, (crossing + 1) % CROSSINGS, later_flagged));
      if (!pattern_selects(stored_link, period - 1)) earlier_flagged = 1'b0;
      return flagged || (offset > slip && earlier_flagged) || (offset < slip && later_flagged);
    endfunction

    function void rule_unlock(int link);
      rule_locked[link] = 1'b0;
      rule_loss[link] = 0;
      rule_quiet[link] = 0;
      for (int k = 0; k < 32; k++) rule_run[link][k] = 0;
    endfunction

    function void rule_token(longint period, int crossing, bit [`MT_IN_LINKS*32-1:0] words, bit [7:0] fcmd);
      rule_token_t token;
      align_era_t  align;
      bit [31:0]   qualify;
      bit [63:0]   window;
      bit [31:0]   aligned;
      bit          counted;
      bit          mismatch;
      bit          drop;
      bit [2:0]    expected_tag;
      int          leader;

      align = align_eras[align_index(period)];
      token.crossing = crossing;
      token.link_error = 1'b0;
      mismatch = 1'b0;
      for (int j = 0; j < `MT_IN_LINKS; j++) begin
        rule_word[j][2] = rule_word[j][1];
        rule_word[j][1] = rule_word[j][0];
        rule_word[j][0] = pattern_selects(j, period) ? generated_capture(period, crossing) : words[32*j+:32];
        rule_valid[j][2] = rule_valid[j][1];
        rule_valid[j][1] = rule_valid[j][0];
        rule_valid[j][0] = 1'b1;
        if (pattern_restarts(j, period)) begin
          rule_valid[j][1] = 1'b0;
          rule_valid[j][2] = 1'b0;
          rule_unlock(j);
        end
        if (fcmd == `MT_FCMD_IN_LINK_RESET) rule_unlock(j);

        // runs
        qualify = qualify_words(rule_word[j][0], rule_word[j][1], rule_word[j][2], rule_valid[j][0],
                                rule_valid[j][1], rule_valid[j][2]);
        counted = rule_valid[j][0] && rule_valid[j][1] && rule_valid[j][2];
        for (int k = 0; k < 32; k++)
          rule_run[j][k] = (counted && qualify[k]) ? ((rule_run[j][k] < 7) ? rule_run[j][k] + 1 : 7) : 0;

        // lock decision
        if (!rule_locked[j]) begin
          leader = mt_lock_rule_pkg::search_step(rule_quiet[j], rule_quiet_by[j], rule_run[j], counted,
                                                 align.lock_n);
          if (leader >= 0) begin
            rule_locked[j] = 1'b1;
            rule_offset[j] = leader;
            rule_loss[j] = 0;
          end
        end else begin
          drop = 1'b0;
          if (qualify[rule_offset[j]]) begin
            rule_loss[j] = 0;
          end else begin
            rule_loss[j]++;
            if (rule_loss[j] >= align.loss_n) drop = 1'b1;
          end
          for (int k = 0; k < 32; k++) if (k != rule_offset[j] && rule_run[j][k] == 7) drop = 1'b1;
          if (drop) rule_unlock(j);
        end

        // delivery and the tag check
        window = {rule_word[j][1], rule_word[j][0]};
        aligned = window[rule_offset[j]+:32];
        token.counted[j] = counted;
        token.qualify[j] = qualify;
        token.locked[j] = rule_locked[j];
        token.delivers[j] = rule_locked[j] && qualify[rule_offset[j]] && align.enable[j];
        if (token.delivers[j] && pattern_selects(j, period) && generated_flagged(period, crossing, rule_offset[j]))
          token.delivers[j] = 1'b0;
        token.cells[j] = token.delivers[j] ? aligned[27:0] : '0;
        expected_tag = 3'(((crossing - rule_tag_offset) % CROSSINGS + CROSSINGS) % CROSSINGS);
        if (token.delivers[j] && aligned[30:28] != expected_tag)
          mismatch = 1'b1;
        else if (align.enable[j] && !token.delivers[j]) token.link_error = 1'b1;
      end
      if (mismatch) begin
        token.link_error = 1'b1;
        if (rule_mismatches < 255) rule_mismatches++;
      end
      token.mismatches = rule_mismatches;
      rule_tokens[period] = token;
    endfunction

    function longint period_at(longint phase0);
      longint offset;
      offset = phase0 - u_source.grid - u_source.shift;
      if (offset < 0 || offset % SLOT != 0) return -1;
      return offset / SLOT;
    endfunction

    // Clears the planned header markers in the strobes not yet put out, and
    // runs the lock rule on each token's words two cycles before its strobe.
    // The marker of crossing p lies in the word of period p - 1, at bit slip - 1.
    task run_lock_rule();
      longint                   at;
      longint                   period;
      int                       place;
      bit [`MT_IN_LINKS*32-1:0] words;
      forever begin
        @(negedge clk);
        if (!u_source.running) continue;

        // markers
        at = cycle + 3;
        period = period_at(at);
        if (period >= 0 && marker_cleared.exists(period + 1) && u_source.events.exists(at)) begin
          words = u_source.events[at].words;
          for (int j = 0; j < `MT_IN_LINKS; j++) begin
            if (!marker_cleared[period+1][j]) continue;
            place = 32 * j + u_source.slip[j] - 1;
            if (u_source.slip[j] == 0 || words[place] !== 1'b1)
              $fatal(1, "no header marker of link %0d to clear for period %0d", j, period + 1);
            words[place] = 1'b0;
          end
          u_source.events[at].words = words;
        end

        // tokens
        at = cycle + 2;
        period = period_at(at);
        if (period >= 0 && u_source.events.exists(at) && u_source.crossing_at(at) >= 0)
          rule_token(period, u_source.crossing_at(at), u_source.events[at].words, u_source.events[at].fcmd);
      end
    endtask

    // LINK_LOCKED and TAG_MISMATCH_COUNT as a byte taken in cycle `taken` reads them
    function bit [11:0] rule_locked_at(longint taken);
      longint period;
      period = (taken - 3 - u_source.grid - u_source.shift) / SLOT;
      for (int i = 0; i < 4 && period >= 0; i++, period--)
        if (rule_tokens.exists(period)) return rule_tokens[period].locked;
      return '0;
    endfunction

    function int rule_mismatches_at(longint taken);
      longint period;
      period = (taken - 5 - u_source.grid - u_source.shift) / SLOT;
      for (int i = 0; i < 4 && period >= 0; i++, period--)
        if (rule_tokens.exists(period)) return rule_tokens[period].mismatches;
      return 0;
    endfunction

    // Claims

    function void claim_add(int link, claim_t entry);
      while (claims[link].size() > 0 && claims[link][$].from >= entry.from) void'(claims[link].pop_back());
      claims[link].push_back(entry);
    endfunction

    function void claim(bit [11:0] links, longint from, claim_kind_e kind);
      claim_t entry;
      entry.from = from;
      entry.kind = kind;
      entry.leader = -1;
      entry.search_start = from;
      entry.run_from = 0;
      entry.copy_cells = 1'b0;
      entry.locked_at = -1;
      entry.failures = 0;
      entry.first_failure = -1;
      for (int j = 0; j < `MT_IN_LINKS; j++) if (links[j]) claim_add(j, entry);
    endfunction

    function void claim_lock(int link, longint from, int leader, longint search_start, int run_from,
                             bit copy_cells = 1'b0);
      claim_t entry;
      entry.from = from;
      entry.kind = CLAIM_LOCK;
      entry.leader = leader;
      entry.search_start = search_start;
      entry.run_from = run_from;
      entry.copy_cells = copy_cells;
      entry.locked_at = -1;
      entry.failures = 0;
      entry.first_failure = -1;
      claim_add(link, entry);
      locks_claimed++;
    endfunction

    // Offset of the header of a link's aligned word: the slip of its stream
    function int boundary(int link, longint period);
      return pattern_selects(link, period) ? pattern_eras[pattern_index(period - 1)].slip : u_source.slip[link];
    endfunction

    // Every link restarts its search on `from`, at its own boundary
    function void claim_search(bit [11:0] links, longint from);
      for (int j = 0; j < `MT_IN_LINKS; j++) if (links[j]) claim_lock(j, from, boundary(j, from), from, 1);
    endfunction

    function int claim_at(int link, longint period);
      int at;
      at = -1;
      foreach (claims[link][i]) if (claims[link][i].from <= period) at = i;
      return at;
    endfunction

    function int run_of(claim_t entry, longint period);
      longint run;
      run = entry.run_from + (period - entry.from);
      return (run < 7) ? int'(run) : 7;
    endfunction

    // Runs on a crossing of a claimed search: the claimed run at the leader,
    // and at every other offset the crossings in a row it has qualified on
    // since the search started
    function bit claim_runs(int link, claim_t entry, longint period, output int runs [32]);
      foreach (runs[k]) runs[k] = 0;
      if (!rule_tokens.exists(period) || !rule_tokens[period].counted[link]) return 1'b0;
      if (!rule_tokens[period].qualify[link][entry.leader]) begin
        tb_log.error($sformatf("link %0d: offset %0d does not qualify on crossing %0d of its search", link,
                               entry.leader, rule_tokens[period].crossing));
        return 1'b0;
      end
      foreach (runs[k]) begin
        for (longint p = period; p >= entry.search_start && runs[k] < 7; p--) begin
          if (!rule_tokens.exists(p) || !rule_tokens[p].counted[link] || !rule_tokens[p].qualify[link][k]) break;
          runs[k]++;
        end
      end
      runs[entry.leader] = run_of(entry, period);
      return 1'b1;
    endfunction

    function bit claim_follower(int link, claim_t entry, longint period);
      bit [31:0] followed;
      if (period - 6 < entry.search_start) return 1'b0;
      followed = '1;
      followed[entry.leader] = 1'b0;
      for (longint p = period - 6; p <= period; p++) begin
        if (!rule_tokens.exists(p) || !rule_tokens[p].counted[link]) return 1'b0;
        followed &= rule_tokens[p].qualify[link];
      end
      return followed != '0;
    endfunction

    // The claimed lock falls on the crossing that ends three quiet ones led
    // by the claimed offset, with its run at LOCK_N
    function bit claim_lock_met(int link, claim_t entry, longint period);
      int runs [32];
      int quiet;
      int quiet_by;
      int locked;
      if (period < entry.from + 2) return 1'b0;
      quiet = 0;
      quiet_by = -1;
      locked = -1;
      for (longint p = period - 2; p <= period; p++) begin
        if (!claim_runs(link, entry, p, runs)) return 1'b0;
        locked = mt_lock_rule_pkg::search_step(quiet, quiet_by, runs, 1'b1, align_eras[align_index(p)].lock_n);
      end
      return locked == entry.leader;
    endfunction

    // Cells as sent: code 4j in bits 27:21
    function bit [27:0] sent_cells(int link, longint period, int crossing);
      bit [27:0] cells;
      bit [31:0] word;
      bit        flagged;
      if (pattern_selects(link, period)) begin
        word = staged_word(period, crossing, flagged);
        return word[27:0];
      end
      if (!u_source.codes_of.exists(period)) begin
        tb_log.error($sformatf("no codes kept for front-end period %0d", period));
        return '0;
      end
      for (int c = 0; c < 4; c++)
        cells[27-7*c-:7] = u_source.codes_of[period][`MT_CODE_W*(4*link+c)+:`MT_CODE_W];
      return cells;
    endfunction

    // The word at the copy's offset, 4 bits below the boundary: bits 27:0 of
    // the aligned word, then the marker and the tag of the next header
    function bit [27:0] copy_cells(int link, longint period, int crossing);
      bit [27:0] cells;
      bit        marker;
      cells = sent_cells(link, period, crossing);
      marker = !(marker_cleared.exists(period + 1) && marker_cleared[period+1][link]);
      return {cells[23:0], marker, 3'((crossing + 1) % CROSSINGS % 8)};
    endfunction

    function void check_claim(int link, longint period, rule_token_t token, bit shown, bit flags_on, bit flag,
                              bit [27:0] got);
      int          at;
      claim_kind_e kind;
      claim_t      entry;
      bit [27:0]   expected;
      bit          failed;
      at = claim_at(link, period);
      if (at < 0) return;
      entry = claims[link][at];
      kind = entry.kind;
      if (kind == CLAIM_LOCK) begin
        if (entry.locked_at == -1 && claim_lock_met(link, entry, period)) begin
          entry.locked_at = period;
          claims[link][at] = entry;
          locks_seen++;
        end else if (entry.locked_at >= 0 && claim_follower(link, entry, period)) begin
          $display("frame of crossing %0d: a random offset of link %0d has followed seven times, its lock drops",
                   token.crossing, link);
          entry.locked_at = -2;
          claims[link][at] = entry;
          claims_ended++;
        end
        if (entry.locked_at == -2) kind = CLAIM_FREE;
        else kind = (entry.locked_at < 0) ? CLAIM_HELD : entry.copy_cells ? CLAIM_COPY : CLAIM_SENT;
      end
      failed = 1'b0;
      case (kind)
        CLAIM_HELD: begin
          if (flags_on && !flag) begin
            tb_log.error($sformatf("frame of crossing %0d: link %0d must not deliver, and the link error flag is clear",
                                   token.crossing, link));
            failed = 1'b1;
          end
          if (shown && got != '0) begin
            tb_log.error($sformatf("frame of crossing %0d: link %0d gives %07h where it must give zero cells",
                                   token.crossing, link, got));
            failed = 1'b1;
          end
          held_words++;
        end
        CLAIM_SENT: begin
          expected = sent_cells(link, period, token.crossing);
          if (shown && got != expected) begin
            tb_log.error($sformatf("frame of crossing %0d: link %0d gives %07h, sent %07h", token.crossing, link,
                                   got, expected));
            failed = 1'b1;
          end
          if (shown) sent_words++;
        end
        CLAIM_COPY: begin
          expected = copy_cells(link, period, token.crossing);
          if (shown && got != expected) begin
            tb_log.error($sformatf("frame of crossing %0d: link %0d gives %07h, its copy's cells are %07h",
                                   token.crossing, link, got, expected));
            failed = 1'b1;
          end
          if (shown) copy_words++;
        end
        default: ;
      endcase
      if (failed) begin
        if (entry.failures == 0) entry.first_failure = token.crossing;
        entry.failures++;
        claims[link][at] = entry;
      end
    endfunction

    function string claim_name(claim_t entry);
      if (entry.kind == CLAIM_HELD) return "zero cells with the flag";
      if (entry.kind != CLAIM_LOCK) return "no claim";
      return entry.copy_cells ? "lock on the copy" : "lock at the boundary";
    endfunction

    function void rule_failed(int crossing);
      if (rule_failures == 0) rule_first_failure = crossing;
      rule_failures++;
    endfunction

    task watch_lock_frames();
      bit [FRAME_BITS-1:0] frame;
      mt_tb_config         layout;
      rule_token_t         token;
      longint              period;
      int                  flags;
      bit                  shown;
      bit                  flags_on;
      bit [27:0]           got;
      bit [27:0]           expected;
      forever begin
        @(negedge clk);
        if (m_link_strobe !== 1'b1 || cycle <= reset_to + 1) continue;
        period = period_at(cycle - L);
        if (period < 0 || !rule_tokens.exists(period)) begin
          tb_log.error($sformatf("frame at cycle %0d belongs to no token", cycle));
          continue;
        end
        token = rule_tokens[period];
        frame = '0;
        frame[MAX_LINKS*32-1:0] = m_link_data;
        layout = (copy_layout_from >= 0 && cycle >= copy_layout_from) ? copy_layout : copy_reset_layout;
        shown = layout.mode == `MT_MODE_REPEATER;
        flags_on = layout.field_enable[`MT_FIELD_FLAGS];
        flags = layout.field_value(frame, `MT_FIELD_FLAGS);
        if (flags_on && flags[`MT_FLAG_LINK] != token.link_error) begin
          tb_log.error($sformatf("frame of crossing %0d: link error flag %0d, the lock rule gives %0d", token.crossing,
                                 flags[`MT_FLAG_LINK], token.link_error));
          rule_failed(token.crossing);
        end
        for (int j = 0; j < `MT_IN_LINKS; j++) begin
          got = '0;
          for (int c = 0; c < 4; c++)
            got[27-7*c-:7] = frame[layout.field_start[`MT_FIELD_PAYLOAD]+`MT_CODE_W*(4*j+c)+:`MT_CODE_W];
          expected = token.delivers[j] ? token.cells[j] : '0;
          if (shown) begin
            rule_words_checked++;
            if (got != expected) begin
              tb_log.error($sformatf("frame of crossing %0d: link %0d gives %07h, the lock rule gives %07h (%s)",
                                     token.crossing, j, got, expected, token.delivers[j] ? "delivered" : "zero"));
              rule_failed(token.crossing);
            end
          end
          check_claim(j, period, token, shown, flags_on, flags[`MT_FLAG_LINK], got);
        end
        copy_frames++;
        if (shown) copy_cell_frames++;
      end
    endtask

    // The lock rule runs in both passes, since it also clears the planned markers
    task start_copy_watch();
      mt_tb_config reset_settings;
      copy_reset_layout = new();
      reset_settings = new();
      align_era(-1, reset_settings);
      pattern_era(-1000, `MT_RST_PATTERN_SOURCE, `MT_RST_PATTERN_LENGTH, `MT_RST_PATTERN_SLIP);
      rule_tag_offset = reset_settings.tag_offset;
      for (int j = 0; j < `MT_IN_LINKS; j++) begin
        for (int i = 0; i < 3; i++) rule_valid[j][i] = 1'b0;
        rule_unlock(j);
      end
      fork
        run_lock_rule();
      join_none
      if (WITH_DUT == 0 || copy_watched) return;
      copy_watched = 1'b1;
      fork
        watch_lock_frames();
      join_none
    endtask

    task copy_finish(string what, int least_copy_words = 0);
      if (WITH_DUT == 0) return;
      $display("%s: %0d frames checked, %0d with cells, %0d link words against the lock rule, %0d LINK_LOCKED reads",
               what, copy_frames, copy_cell_frames, rule_words_checked, lock_reads);
      $display("%s: %0d held, %0d sent and %0d copy words claimed, %0d of %0d claimed locks seen, %0d ended by a random follower",
               what, held_words, sent_words, copy_words, locks_seen, locks_claimed, claims_ended);
      foreach (claims[j, i]) begin
        if (!rule_tokens.exists(claims[j][i].from)) continue;
        if (claims[j][i].kind == CLAIM_LOCK && claims[j][i].locked_at == -1)
          $display("%s: link %0d did not lock in the search claimed from crossing %0d, for want of quiet crossings", what,
                   j, rule_tokens[claims[j][i].from].crossing);
        if (claims[j][i].failures > 0)
          $display("%s: link %0d, %s from crossing %0d: %0d frames fail, the first of crossing %0d", what, j,
                   claim_name(claims[j][i]), rule_tokens[claims[j][i].from].crossing, claims[j][i].failures,
                   claims[j][i].first_failure);
      end
      if (rule_failures > 0)
        $display("%s: %0d link words or flags differ from the lock rule, the first in the frame of crossing %0d", what,
                 rule_failures, rule_first_failure);
      foreach (read_failures[i]) $display("%s: %s", what, read_failures[i]);
      if (copy_cell_frames < 200 || held_words < 100 || sent_words < 100 || copy_words < least_copy_words ||
          locks_seen == 0)
        tb_log.error($sformatf("%s: too few frames checked", what));
    endtask

    // Stimulus helpers

    // Copies of `links` lose their marker from `from` on, or get it back
    function void copy_off(bit [11:0] links, longint from);
      for (longint p = from; p < from + COPY_HORIZON; p++)
        u_source.header_copy_gap[p] = u_source.header_copy_gap.exists(p) ? u_source.header_copy_gap[p] | links : links;
    endfunction

    function void copy_on(bit [11:0] links, longint from);
      for (longint p = from; p < from + COPY_HORIZON; p++) begin
        if (!u_source.header_copy_gap.exists(p)) continue;
        u_source.header_copy_gap[p] &= ~links;
        if (u_source.header_copy_gap[p] == '0) u_source.header_copy_gap.delete(p);
      end
    endfunction

    function void copy_gap(bit [11:0] links, longint first, longint last);
      for (longint p = first; p <= last; p++)
        u_source.header_copy_gap[p] = u_source.header_copy_gap.exists(p) ? u_source.header_copy_gap[p] | links : links;
    endfunction

    function void clear_markers(bit [11:0] links, longint first, longint last);
      if (first <= u_source.period_next() + 1) $fatal(1, "header markers of period %0d cleared too late", first);
      for (longint p = first; p <= last; p++)
        marker_cleared[p] = marker_cleared.exists(p) ? marker_cleared[p] | links : links;
    endfunction

    function void input_link_reset(longint period);
      u_source.fcmd_plan[period] = `MT_FCMD_IN_LINK_RESET;
    endfunction

    // Power-up at the reset values with idle fast commands, the front end's
    // crossing numbers matching the block's from crossing 0 (period 1)
    task copy_power_up(bit [11:0] held = '0);
      longint release_at;
      claim('1, 0, CLAIM_HELD);
      for (int j = 0; j < `MT_IN_LINKS; j++) if (!held[j]) claim_lock(j, 3, u_source.slip[j], 3, 1);
      release_at = rng.range(6, 24);
      reset_to = release_at;
      u_source.plan_reset(0, release_at);
      tb_log.stim($sformatf("reset 0 %0d", release_at));
      u_source.current.fe_count = CROSSINGS - 2;
      u_source.start(release_at + 2 + rng.range(0, 30));
      wait_cycle(release_at);
      rst_n = 1'b1;
      wait_periods(6);
      if (u_source.crossing_at(u_source.phase0_of(1)) != 0) $fatal(1, "crossing 0 is not period 1");
    endtask

    // The repeater table, with the error flags, and LOCK_N
    task copy_repeater(int lock_n = `MT_RST_LOCK_N);
      mt_tb_config next;
      longint      target_period;
      if (MAX_LINKS < REPEATER_MIN_LINKS) $fatal(1, "the header copy tests need MAX_LINKS %0d or more",
                                                 REPEATER_MIN_LINKS);
      next = new();
      next.copy_from(shadow);
      draw_mode(next, `MT_MODE_REPEATER, FIELD_FLAGS);
      next.lock_n = lock_n;
      write_settings(next);
      shadow.copy_from(next);
      commit(400, target_period);
      align_era(target_period, shadow);
      copy_layout = new();
      copy_layout.copy_from(next);
      copy_layout_from = u_source.phase0_of(target_period) + L;
      wait_cycle(copy_layout_from + SLOT);
      activate(copy_layout_from, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    task copy_lock_n(int lock_n);
      longint target_period;
      write_reg(`MT_REG_LOCK_N, 8'(lock_n));
      shadow.lock_n = lock_n;
      commit(400, target_period);
      align_era(target_period, shadow);
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      read_expect(`MT_REG_COMMIT_STATUS, 8'h01 << `MT_STATUS_DONE, $sformatf("LOCK_N %0d committed", lock_n));
      $display("LOCK_N %0d from crossing %0d", lock_n, u_source.crossing_at(u_source.phase0_of(target_period)));
    endtask

    // LINK_LOCKED, one byte a read so that the cycle each is taken in is
    // known, against the lock rule and against the bits the test expects
    task copy_locked(bit [11:0] set, bit [11:0] clear, string what);
      mt_i2c_request request;
      bit [7:0]      low;
      bit [7:0]      high;
      longint        low_at;
      longint        high_at;
      bit [11:0]     got;
      bit [11:0]     rule;
      bit [11:0]     rule_low;
      bit [11:0]     rule_high;
      request = new(I2C_READ, `MT_REG_LINK_LOCKED_LO, 1);
      i2c(request);
      low = request.data[0];
      low_at = request.first_read_cycle + LOCK_READ_DELAY;
      request = new(I2C_READ, `MT_REG_LINK_LOCKED_HI, 1);
      i2c(request);
      high = request.data[0];
      high_at = request.first_read_cycle + LOCK_READ_DELAY;
      if (WITH_DUT == 0) return;
      lock_reads++;
      got = {high[3:0], low};
      rule_low = rule_locked_at(low_at);
      rule_high = rule_locked_at(high_at);
      rule = {rule_high[11:8], rule_low[7:0]};
      if (high[7:4] != 4'h0 || got != rule) begin
        tb_log.error($sformatf("%s: LINK_LOCKED %02h %02h, the lock rule gives %03h", what, high, low, rule));
        read_failures.push_back($sformatf("%s: LINK_LOCKED %03h, the lock rule %03h", what, got, rule));
      end
      if ((got & set) != set || (got & clear) != '0) begin
        tb_log.error($sformatf("%s: LINK_LOCKED %03h, expected set %03h and clear %03h", what, got, set, clear));
        read_failures.push_back($sformatf("%s: LINK_LOCKED %03h, expected set %03h and clear %03h", what, got, set,
                                          clear));
      end
    endtask

    task copy_mismatches(string what);
      mt_i2c_request request;
      int            rule;
      request = new(I2C_READ, `MT_REG_TAG_MISMATCH_COUNT, 1);
      i2c(request);
      if (WITH_DUT == 0) return;
      rule = rule_mismatches_at(request.first_read_cycle + LOCK_READ_DELAY);
      if (request.data[0] !== 8'(rule) || rule != 0) begin
        tb_log.error($sformatf("%s: TAG_MISMATCH_COUNT %02h, the lock rule gives %0d, expected 0", what,
                               request.data[0], rule));
        read_failures.push_back($sformatf("%s: TAG_MISMATCH_COUNT %02h, the lock rule %0d", what, request.data[0],
                                          rule));
      end
    endtask

    // Until the frame of a period has left
    task wait_frame_of(longint period);
      wait_cycle(u_source.phase0_of(period) + L + 1);
    endtask

    // The copy of each link in `links` stops on `from`, and the link locks at
    // its boundary, whose run is 7 by then
    function void copy_stop(bit [11:0] links, longint from, longint search_start);
      copy_off(links, from);
      for (int j = 0; j < `MT_IN_LINKS; j++) if (links[j]) claim_lock(j, from, u_source.slip[j], search_start, 7);
    endfunction

    // Stop every copy, wait for the locks and read them back
    task copy_stop_and_lock(bit [11:0] links, longint search_start, string what);
      longint stop;
      stop = u_source.period_next() + 3;
      copy_stop(links, stop, search_start);
      copy_locked(12'hFFF, '0, what);
      copy_mismatches(what);
    endtask

    // Header copies from crossing 0 on link 4 at boundary 6 and on two other
    // links at boundaries 4 and 7 to 31. They never lock while the copy
    // follows. A copy that stops for good lets its link lock at the header,
    // and one that follows again drops the lock on its seventh crossing. A
    // copy that misses one crossing keeps its link unlocked, and one that
    // misses two lets it lock until the copy has followed seven times.
    task test_lock_copy();
      bit [11:0] copies;
      bit [11:0] rest;
      int        others [$];
      longint    start;
      longint    stop;
      longint    gap;
      u_source.keep_codes = 1'b1;
      u_source.cells.kind = CELLS_RANDOM;
      for (int j = 0; j < `MT_IN_LINKS; j++) if (j != 4) others.insert(rng.range(0, others.size()), j);
      u_source.slip[4] = 6;
      u_source.slip[others[0]] = 4;
      u_source.slip[others[1]] = rng.range(7, 31);
      copies = (12'd1 << 4) | (12'd1 << others[0]) | (12'd1 << others[1]);
      rest = copies & ~12'h010;
      u_source.header_copy = copies;
      $display("header copies on links %03h, offsets 6, 4 and %0d", copies, u_source.slip[others[1]]);

      start_copy_watch();
      copy_power_up(copies);
      wait_periods(40);
      copy_locked(~copies, copies, "copies from crossing 0");
      repeat (2) begin
        wait_periods(rng.range(5, 40));
        copy_locked(~copies, copies, "copies from crossing 0");
      end

      copy_repeater();
      copy_locked(~copies, copies, "copies in repeater mode");

      // link 4's copy stops, and comes back after the lock
      stop = u_source.period_next() + 3;
      copy_stop(12'h010, stop, 3);
      copy_locked(~rest, rest, "link 4 after its copy stopped");
      copy_mismatches("link 4 after its copy stopped");
      start = u_source.period_next() + 3;
      copy_on(12'h010, start);
      claim(12'h010, start + 6, CLAIM_HELD);
      copy_locked(~copies, copies, "link 4 after its copy came back");

      // the other two miss one crossing, then two
      gap = u_source.period_next() + 3;
      copy_gap(rest, gap, gap);
      wait_frame_of(gap + 4);
      gap = u_source.period_next() + 3;
      copy_gap(rest, gap, gap + 1);
      for (int j = 0; j < `MT_IN_LINKS; j++) if (rest[j]) claim_lock(j, gap, u_source.slip[j], 3, 7);
      claim(rest, gap + 8, CLAIM_HELD);
      copy_locked(~copies, copies, "copies back after missing two crossings");
      copy_mismatches("copies back after missing two crossings");

      // input link reset while the copies follow
      start = u_source.period_next() + 3;
      input_link_reset(start);
      claim(copies, start, CLAIM_HELD);
      claim_search(~copies, start);
      wait_periods(40);
      copy_locked(~copies, copies, "copies after an input link reset");
      copy_stop_and_lock(copies, start, "every copy stopped after the input link reset");
      copy_finish("lock_copy");
    endtask

    // Whether, at slip 12, no offset but the header's and the copy's 8
    // qualifies on two crossings in a row of a replay of `count` entries.
    // With `first`, the replay starts after a commit with T + 3 replaying
    // entry `first`, T + 1 staged without the memory, and no other offset
    // may qualify on T + 3 either. With `as_stored` the words keep their own
    // header, else the marker and the entry's tag replace it.
    function bit replay_clean(bit [31:0] words [16], int count, int first = -1, bit as_stored = 1'b0);
      bit [31:0] capture [$];
      bit [63:0] both;
      bit [31:0] qualify;
      bit [31:0] last_qualify;
      int        entry;
      for (int m = -2; m < 3 * count; m++) begin
        entry = (m + (first < 0 ? 0 : first) + 4 * count) % count;
        both[63:32] = (m == -2 && first >= 0) ? 32'd0 : as_stored ? words[entry] :
            {1'b1, 3'(entry), words[entry][27:0]};
        entry = (entry + 1) % count;
        both[31:0] = as_stored ? words[entry] : {1'b1, 3'(entry), words[entry][27:0]};
        capture.push_back(both[51:20]);
      end
      last_qualify = '0;
      for (int m = 0; m < 3 * count; m++) begin
        qualify = qualify_words(capture[m+2], capture[m+1], capture[m], 1'b1, 1'b1, 1'b1);
        qualify[12] = 1'b0;
        qualify[8] = 1'b0;
        if ((m == 0 && first >= 0 && qualify != '0) || (qualify & last_qualify) != '0) return 1'b0;
        last_qualify = qualify;
      end
      return 1'b1;
    endfunction

    // Random bits of the stored words of lock_copy_pattern, drawn until the
    // replay with entries `broken` and the next one broken is clean
    bit [31:0] copy_random [16];

    function void draw_copy_entries(int broken);
      bit [31:0] words [16];
      int        tries;
      tries = 0;
      do begin
        for (int e = 0; e < 8; e++) begin
          words[e] = rng.next();
          words[e][27:24] = {e != broken && e != (broken + 1) % 8, 3'(e)};
        end
        tries++;
        if (tries == 500) $fatal(1, "no clean entries for the generator case");
      end while (!replay_clean(words, 8));
      foreach (words[e]) copy_random[e] = words[e];
    endfunction

    // Word `link` of one entry, cell 4j holding the copy {1, e} of the
    // replaced header in code bits 6:3, its marker cleared when broken
    task copy_entry(int link, int entry, bit broken);
      bit [7:0]  data [$];
      bit [31:0] word;
      word = copy_random[entry];
      word[27:24] = {!broken, 3'(entry)};
      stored_word[entry] = word;
      data = '{word[7:0], word[15:8], word[23:16], word[31:24]};
      write_bytes(pattern_address(entry, link), data);
    endtask

    // The pattern group with slip 12 and the header replaced unless `header`
    // is 0, 400 crossings ahead, with LOCK_N when given. With `entry_zero` the
    // target is moved on so that its crossing T + entry_zero replays entry 0
    // at length 16, at least 60 crossings before the counter wraps.
    task copy_pattern_commit(bit [11:0] source, int length, output longint target_period, input int lock_n = -1,
                             input int entry_zero = -1, input bit header = 1'b1);
      bit [7:0] data [$];
      int       target;
      data = '{8'(source), 8'(source >> 8), 8'(length), 8'd12, 8'(header)};
      write_bytes(`MT_REG_PATTERN_SOURCE_LO, data);
      if (lock_n >= 0) begin
        write_reg(`MT_REG_LOCK_N, 8'(lock_n));
        shadow.lock_n = lock_n;
      end
      target = (u_source.crossing_next() + 400) % CROSSINGS;
      if (entry_zero >= 0) begin
        target += (16 - (target + entry_zero) % 16) % 16;
        if (target + 60 >= CROSSINGS) target = 16 - entry_zero;
      end
      target_period = u_source.period_of_crossing(target);
      arm(target);
      if (cycle + 4 * SLOT > u_source.phase0_of(target_period))
        $fatal(1, "commit to crossing %0d armed too late", target);
      align_era(target_period, shadow);
      pattern_era(target_period, source, length, 12, header);
      pattern_source_now = source;
      pattern_length_now = length;
      pattern_slip_now = 12;
      pattern_header_now = header;
      pattern_commits++;
      $display("pattern commit to crossing %0d: source %03h, length code %0d", target, source, length);
    endtask

    task copy_pattern_applied(longint target_period);
      wait_cycle(u_source.phase0_of(target_period) + L + SLOT);
      activate(u_source.phase0_of(target_period) + L, shadow);
      read_regs(`MT_REG_COMMIT_TARGET_LO, 4);
    endtask

    // One link on the generator, every entry with the copy at offset 8: never
    // locked, after the commit and after an input link reset. Then one entry
    // without the copy, which still leaves no three quiet crossings in a row,
    // and two entries in a row without it, which let the link lock, since the
    // copy then follows six crossings at most.
    task test_lock_copy_pattern();
      int        link;
      int        broken;
      bit [11:0] source;
      longint    target_period;
      longint    reset_period;
      u_source.keep_codes = 1'b1;
      u_source.cells.kind = CELLS_RANDOM;
      start_copy_watch();
      copy_power_up();
      copy_repeater();
      link = rng.range(0, `MT_IN_LINKS - 1);
      source = 12'd1 << link;
      stored_link = link;
      broken = rng.range(0, 7);
      $display("generator on link %0d, entries from %0d break the copy in the second part", link, broken);
      draw_copy_entries(broken);
      for (int e = 0; e < 8; e++) copy_entry(link, e, 1'b0);
      copy_locked(12'hFFF, '0, "every link on the deserializer");

      // every entry with the copy
      copy_pattern_commit(source, 3, target_period);
      claim(source, target_period + 1, CLAIM_HELD);
      copy_pattern_applied(target_period);
      copy_locked(~source, source, "the generator's copy at offset 8");
      reset_period = u_source.period_next() + 3;
      input_link_reset(reset_period);
      claim_search(~source, reset_period);
      wait_periods(40);
      copy_locked(~source, source, "the generator's copy at offset 8 after an input link reset");
      copy_mismatches("the generator's copy at offset 8 after an input link reset");

      // back to the deserializer, entry `broken` rewritten without the copy
      copy_pattern_commit('0, 3, target_period);
      claim(source, target_period + 1, CLAIM_HELD);
      claim_search(source, target_period + 3);
      copy_pattern_applied(target_period);
      copy_entry(link, broken, 1'b1);
      copy_locked(12'hFFF, '0, "back on the deserializer");

      // one entry without the copy
      copy_pattern_commit(source, 3, target_period);
      claim(source, target_period + 1, CLAIM_HELD);
      copy_pattern_applied(target_period);
      copy_locked(~source, source, "the generator with one entry broken");
      reset_period = u_source.period_next() + 3;
      input_link_reset(reset_period);
      claim_search(~source, reset_period);
      wait_periods(40);
      copy_locked(~source, source, "the generator with one entry broken after an input link reset");

      // back to the deserializer, and the next entry broken too
      copy_pattern_commit('0, 3, target_period);
      claim(source, target_period + 1, CLAIM_HELD);
      claim_search(source, target_period + 3);
      copy_pattern_applied(target_period);
      copy_entry(link, (broken + 1) % 8, 1'b1);

      // two entries in a row without the copy
      copy_pattern_commit(source, 3, target_period);
      claim(source, target_period + 1, CLAIM_HELD);
      claim_search(source, target_period + 3);
      copy_pattern_applied(target_period);
      copy_locked(12'hFFF, '0, "the generator with two entries broken");
      copy_mismatches("the generator with two entries broken");
      reset_period = u_source.period_next() + 3;
      input_link_reset(reset_period);
      claim_search('1, reset_period);
      wait_periods(40);
      copy_locked(12'hFFF, '0, "the generator with two entries broken after an input link reset");
      copy_mismatches("the generator with two entries broken after an input link reset");
      pattern_read_status();
      copy_finish("lock_copy_pattern");
    endtask

    // Copy links for the new cases: link 0 at boundary 21, link 7 at 24 and
    // two more at other boundaries of 4 and up, one of them 4 to 7
    function bit [11:0] copy_links(ref int links [$]);
      bit [11:0] mask;
      int        link;
      int        boundary;
      links = '{0, 7};
      u_source.slip[0] = 21;
      u_source.slip[7] = 24;
      mask = 12'h081;
      for (int i = 0; i < 2; i++) begin
        do link = rng.range(1, 11); while (mask[link]);
        do boundary = (i == 0) ? rng.range(4, 7) : rng.range(8, 31); while (boundary == 21 || boundary == 24);
        u_source.slip[link] = boundary;
        mask[link] = 1'b1;
        links.push_back(link);
      end
      u_source.header_copy = mask;
      foreach (links[i]) $display("link %0d: boundary %0d, copy at offset %0d", links[i], u_source.slip[links[i]],
                                  u_source.slip[links[i]] - 4);
      return mask;
    endfunction

    // Copies stopped from crossing 0, every link locked, repeater table
    task copy_case_start(bit [11:0] copies, int lock_n);
      u_source.keep_codes = 1'b1;
      u_source.cells.kind = CELLS_RANDOM;
      copy_off(copies, 0);
      start_copy_watch();
      copy_power_up();
      copy_repeater(lock_n);
      copy_locked(12'hFFF, '0, "every link at its boundary");
    endtask

    // One header bit error in searches where the header and its copy both
    // follow: a search started by an input link reset, and one after a lock
    // lost to LOSS_N header failures. The error falls on the first counted
    // crossing of the search on one link, the second on another and later on
    // the others, at LOCK_N 1, 3 and 7. No crossing is quiet three times in a
    // row, so no link locks until its copy stops.
    task test_lock_copy_error();
      int        links [$];
      bit [11:0] copies;
      int        lock_ns [3] = '{1, 3, 7};
      int        position [4];
      int        loss_n;
      longint    start;
      longint    fail;
      copies = copy_links(links);
      copy_case_start(copies, lock_ns[0]);
      loss_n = shadow.loss_n;
      for (int round = 0; round < 3; round++) begin
        if (round > 0) copy_lock_n(lock_ns[round]);

        // input link reset
        for (int i = 0; i < 4; i++) begin
          case ((i + round) % 4)
            0: position[i] = 0;
            1: position[i] = 1;
            2: position[i] = rng.range(2, 5);
            default: position[i] = rng.range(6, 12);
          endcase
        end
        start = u_source.period_next() + 6;
        $display("LOCK_N %0d: input link reset on crossing %0d, header errors %0d, %0d, %0d and %0d crossings later",
                 lock_ns[round], u_source.crossing_next() + 6, position[0], position[1], position[2], position[3]);
        copy_on(copies, start - 2);
        input_link_reset(start);
        for (int i = 0; i < 4; i++) clear_markers(12'd1 << links[i], start + position[i], start + position[i]);
        claim(copies, start, CLAIM_HELD);
        claim_search(~copies, start);
        copy_locked(~copies, copies, "header errors in the search after an input link reset");
        copy_mismatches("header errors in the search after an input link reset");
        copy_stop_and_lock(copies, start, "copies stopped after the input link reset");

        // lost lock
        fail = u_source.period_next() + 4;
        for (int i = 0; i < 4; i++) begin
          case ((i + round + 2) % 4)
            0: position[i] = 0;
            1: position[i] = 1;
            2: position[i] = rng.range(2, 5);
            default: position[i] = rng.range(6, 12);
          endcase
        end
        $display("LOCK_N %0d: headers fail from crossing %0d, header errors %0d, %0d, %0d and %0d crossings into the next search",
                 lock_ns[round], u_source.crossing_next() + 4, position[0], position[1], position[2], position[3]);
        clear_markers(copies, fail, fail + loss_n - 1);
        copy_on(copies, fail + 2);
        for (int i = 0; i < 4; i++)
          clear_markers(12'd1 << links[i], fail + loss_n + position[i], fail + loss_n + position[i]);
        claim(copies, fail, CLAIM_HELD);
        copy_locked(~copies, copies, "header errors in the search after a lost lock");
        copy_mismatches("header errors in the search after a lost lock");
        copy_stop_and_lock(copies, fail + loss_n, "copies stopped after the lost lock");
      end
      copy_finish("lock_copy_error");
    endtask

    // The copy follows before the headers: after an input link reset the
    // headers of each copy link miss their marker up to crossing c1. The
    // link locks on the copy and gives its cells up to c1 + 5, and drops the
    // lock on c1 + 6, the copy's seventh crossing beside the header. One link
    // has its headers back late, so that LINK_LOCKED shows it locked.
    task test_lock_copy_early();
      int        links [$];
      bit [11:0] copies;
      int        lock_ns [3] = '{7, 1, 3};
      longint    headers [4];
      longint    start;
      longint    last;
      int        late;
      copies = copy_links(links);
      copy_case_start(copies, lock_ns[0]);
      for (int round = 0; round < 3; round++) begin
        if (round > 0) copy_lock_n(lock_ns[round]);
        late = round % 4;
        start = u_source.period_next() + 6;
        last = start;
        for (int i = 0; i < 4; i++) begin
          headers[i] = (i == late) ? start + 300 :
                       start + ((lock_ns[round] > 3) ? lock_ns[round] : 3) + rng.range(2, 12);
          if (headers[i] > last) last = headers[i];
        end
        $display("LOCK_N %0d: input link reset on crossing %0d, headers from %0d, %0d, %0d and %0d crossings later",
                 lock_ns[round], u_source.crossing_next() + 6, headers[0] - start, headers[1] - start,
                 headers[2] - start, headers[3] - start);
        copy_on(copies, start - 2);
        input_link_reset(start);
        for (int i = 0; i < 4; i++) begin
          clear_markers(12'd1 << links[i], start, headers[i] - 1);
          claim_lock(links[i], start, u_source.slip[links[i]] - 4, start, 1, 1'b1);
          claim(12'd1 << links[i], headers[i] + 6, CLAIM_HELD);
        end
        claim_search(~copies, start);
        copy_locked(~copies | (12'd1 << links[late]), copies & ~(12'd1 << links[late]),
                    "one link still locked on its copy");
        copy_mismatches("one link still locked on its copy");
        wait_frame_of(last + 8);
        copy_locked(~copies, copies, "every header back beside its copy");
        copy_stop_and_lock(copies, last + 7, "copies stopped after the headers came back");
      end
      copy_finish("lock_copy_early", 30);
    endtask

    // Entries for the generator case: 0 to 3 without the copy's marker, 4 to
    // 15 with it, drawn until the replay after the commit is clean
    function void draw_follower_entries();
      bit [31:0] words [16];
      int        tries;
      tries = 0;
      do begin
        for (int e = 0; e < 16; e++) begin
          words[e] = rng.next();
          words[e][31:24] = {1'b1, 3'(e), e >= 4, 3'(e)};
        end
        tries++;
        if (tries == 500) $fatal(1, "no clean entries for the generator case");
      end while (!replay_clean(words, 16, 0));
      foreach (words[e]) stored_word[e] = words[e];
    endfunction

    // Links locked at their boundary, then their copies start to follow. The
    // lock drops on the seventh crossing of the copy's run. One link's copy
    // first misses every seventh crossing, so that it follows six times in a
    // row, and keeps the lock until its copy follows seven. Then the same on
    // the generator, whose entries 4 to 15 hold the copy: after the commit
    // the link locks on entry 2 and drops the lock on entry 10.
    task test_lock_copy_follower();
      int        links [$];
      bit [11:0] copies;
      bit [11:0] pattern;
      int        lock_ns [2] = '{3, 7};
      int        six;
      int        link;
      longint    begins [4];
      longint    drop;
      longint    last;
      longint    target_period;
      copies = copy_links(links);
      copy_case_start(copies, lock_ns[0]);
      for (int round = 0; round < 2; round++) begin
        if (round > 0) copy_lock_n(lock_ns[round]);
        six = (round == 0) ? 1 : 2;
        last = 0;
        for (int i = 0; i < 4; i++) begin
          begins[i] = u_source.period_next() + 4 + rng.range(0, 10);
          copy_on(12'd1 << links[i], begins[i]);
          if (i == six) begin
            for (int g = 0; g < 6; g++) copy_gap(12'd1 << links[i], begins[i] + 6 + 7 * g, begins[i] + 6 + 7 * g);
            drop = begins[i] + 6 + 7 * 5 + 7;
          end else begin
            drop = begins[i] + 6;
          end
          claim(12'd1 << links[i], drop, CLAIM_HELD);
          if (drop > last) last = drop;
          $display("LOCK_N %0d: link %0d's copy follows from crossing %0d, lock dropped on %0d", lock_ns[round],
                   links[i], u_source.crossing_next() + begins[i] - u_source.period_next(),
                   u_source.crossing_next() + drop - u_source.period_next());
        end
        copy_locked(~copies, copies, "copies following beside locked headers");
        copy_mismatches("copies following beside locked headers");
        wait_frame_of(last + 2);
        copy_stop_and_lock(copies, last + 1, "copies stopped after the dropped locks");
      end

      // generator
      do link = rng.range(0, 11); while (copies[link]);
      pattern = 12'd1 << link;
      stored_link = link;
      $display("generator on link %0d", link);
      draw_follower_entries();
      for (int e = 0; e < 16; e++) begin
        bit [7:0] data [$];
        data = '{stored_word[e][7:0], stored_word[e][15:8], stored_word[e][23:16], stored_word[e][31:24]};
        write_bytes(pattern_address(e, link), data);
      end
      copy_pattern_commit(pattern, 4, target_period, 3, 3);
      claim(pattern, target_period + 1, CLAIM_HELD);
      claim_lock(link, target_period + 3, 12, target_period + 3, 1);
      claim(pattern, target_period + 13, CLAIM_HELD);
      claim_lock(link, target_period + 19, 12, target_period + 14, 6);
      claim(pattern, target_period + 29, CLAIM_HELD);
      claim(pattern, target_period + 35, CLAIM_FREE);
      copy_pattern_applied(target_period);
      copy_locked(~pattern, '0, "the generator's copy after the commit");
      copy_mismatches("the generator's copy after the commit");
      pattern_read_status();

      // back to the deserializer
      copy_pattern_commit('0, 4, target_period);
      claim(pattern, target_period + 1, CLAIM_HELD);
      claim_search(pattern, target_period + 3);
      copy_pattern_applied(target_period);
      copy_locked(12'hFFF, '0, "back on the deserializer");
      copy_mismatches("back on the deserializer");
      copy_finish("lock_copy_follower");
    endtask

    // Misses of a counting copy

    typedef struct {
      int     link;
      longint x;
      int     error;
      bit     deep;
    } miss_t;

    miss_t misses [$];

    function int period_tag(longint period);
      return (u_source.crossing_next() + int'(period - u_source.period_next())) % CROSSINGS % 8;
    endfunction

    function void miss_note(int link, longint x, int error, bit deep);
      miss_t miss;
      miss.link = link;
      miss.x = x;
      miss.error = error;
      miss.deep = deep;
      misses.push_back(miss);
    endfunction

    // The copy of `link` misses crossing x, and its header loses the marker
    // `error` crossings later
    function void miss_plan(int link, longint x, int error, bit deep);
      copy_gap(12'd1 << link, x, x);
      clear_markers(12'd1 << link, x + error, x + error);
      miss_note(link, x, error, deep);
    endfunction

    // The words around each miss must qualify as planned, or the search is
    // not the one the test means. Another offset may qualify once beside a
    // leader whose run is 2 or more. Offset k - 1 does so on x when the tag
    // is 4 to 7, because its marker is tag bit 2 and its tag ends in the
    // copy's marker, so a miss on the first counted crossing needs a tag of
    // 0 to 3.
    function void miss_check(string what);
      bit [31:0] qualify;
      bit [31:0] others;
      bit [31:0] last_others;
      bit [31:0] want;
      bit        alone;
      int        k;
      foreach (misses[i]) begin
        k = boundary(misses[i].link, misses[i].x);
        last_others = '0;
        for (longint p = misses[i].x - 1; p <= misses[i].x + 3; p++) begin
          if (!rule_tokens.exists(p) || !rule_tokens[p].counted[misses[i].link]) begin
            if (p >= misses[i].x || misses[i].deep)
              tb_log.error($sformatf("%s: link %0d, crossing %0d of a planned miss is not counted", what,
                                     misses[i].link, p));
            continue;
          end
          qualify = rule_tokens[p].qualify[misses[i].link];
          others = qualify & ~(32'd1 << k) & ~(32'd1 << (k - 4));
          want = '0;
          if (p != misses[i].x + misses[i].error) want[k] = 1'b1;
          if (p != misses[i].x) want[k-4] = 1'b1;
          alone = (p == misses[i].x && !misses[i].deep) || (p == misses[i].x + 1 && misses[i].error == 1);
          if (p >= misses[i].x && ((qualify & ~others) != want || (alone && others != '0)))
            tb_log.error($sformatf("%s: link %0d qualifies at offsets %08h on crossing %0d, %0d after its copy missed",
                                   what, misses[i].link, qualify, rule_tokens[p].crossing, p - misses[i].x));
          if ((others & last_others) != '0)
            tb_log.error($sformatf("%s: link %0d, offsets %08h qualify twice in a row up to crossing %0d", what,
                                   misses[i].link, others & last_others, rule_tokens[p].crossing));
          last_others = others;
        end
      end
      misses.delete();
    endfunction

    function longint low_read_start(longint period);
      return u_source.phase0_of(period) + 10 - LOCK_READ_DELAY - u_i2c.read_ack_delay();
    endfunction

    // First period from `earliest` on whose LINK_LOCKED_LO a read can take
    function longint low_read_period(longint earliest);
      longint period;
      period = earliest;
      while (low_read_start(period) < cycle + 8 || low_read_start(period) < u_i2c.idle_since + `MT_I2C_MIN_PHASE)
        period++;
      return period;
    endfunction

    // LINK_LOCKED_LO taken at slot phase 10 of `period`, with every link
    // locked but those of `clear`
    task copy_locked_low_at(longint period, bit [11:0] clear, string what);
      mt_i2c_request request;
      bit [11:0]     rule;
      bit [7:0]      got;
      request = new(I2C_READ, `MT_REG_LINK_LOCKED_LO, 1);
      request.start_at = low_read_start(period);
      i2c(request);
      if (WITH_DUT == 0) return;
      lock_reads++;
      got = request.data[0];
      rule = rule_locked_at(request.first_read_cycle + LOCK_READ_DELAY);
      if (got != rule[7:0] || got != ~clear[7:0]) begin
        tb_log.error($sformatf("%s: LINK_LOCKED_LO %02h on crossing %0d, the lock rule gives %02h, expected %02h",
                               what, got, rule_tokens[period].crossing, rule[7:0], ~clear[7:0]));
        read_failures.push_back($sformatf("%s: LINK_LOCKED_LO %02h, the lock rule %02h, expected %02h", what, got,
                                          rule[7:0], ~clear[7:0]));
      end
    endtask

    // One search of the copy links with two misses each: on its first counted
    // crossing, and deep in the tie that follows, where the LINK_LOCKED_LO
    // read falls five crossings later. The header errors are one and two
    // crossings after the misses, both two at LOCK_N 3. The search follows
    // an input link reset, or a lock lost to LOSS_N header failures.
    task miss_search(int links [$], bit [11:0] copies, int lock_n, int search, bit lost);
      longint start;
      longint fail;
      longint deep;
      int     first_error [4];
      int     deep_error [4];
      string  what;
      what = lost ? "search after a lost lock" : "search after an input link reset";
      u_source.cells.kind = CELLS_ZERO;
      fail = u_source.period_next() + 8;
      start = lost ? fail + shadow.loss_n : fail;
      while (period_tag(start) >= 4) begin
        fail++;
        start++;
      end
      if (lost) begin
        clear_markers(copies, fail, start - 1);
        copy_on(copies, fail + 2);
        claim(copies, fail, CLAIM_HELD);
      end else begin
        copy_on(copies, start - 2);
        input_link_reset(start);
        claim(copies, start, CLAIM_HELD);
        claim_search(~copies, start);
      end

      deep = low_read_period(start + 22) - 5;
      for (int i = 0; i < 4; i++) begin
        first_error[i] = (lock_n >= 3) ? 2 : 1 + (i + search) % 2;
        deep_error[i] = (lock_n >= 3) ? 2 : 3 - first_error[i];
        miss_plan(links[i], start, first_error[i], 1'b0);
        miss_plan(links[i], deep, deep_error[i], 1'b1);
      end
      $display("LOCK_N %0d, %s: copies miss crossings %0d and %0d, header errors %0d, %0d, %0d and %0d, then %0d, %0d, %0d and %0d crossings later",
               lock_n, what, u_source.crossing_next() + start - u_source.period_next(),
               u_source.crossing_next() + deep - u_source.period_next(), first_error[0], first_error[1],
               first_error[2], first_error[3], deep_error[0], deep_error[1], deep_error[2], deep_error[3]);
      copy_locked_low_at(deep + 5, copies, what);
      miss_check(what);
      copy_stop_and_lock(copies, start, {"copies stopped after the ", what});
      u_source.cells.kind = CELLS_RANDOM;
    endtask

    // Entries for the generator search: the copy's marker cleared in entry 0
    // and the stored header's in entry 2, random bits drawn until the replay
    // is clean
    function void draw_miss_entries();
      bit [31:0] words [16];
      int        tries;
      tries = 0;
      do begin
        foreach (words[e]) begin
          words[e] = rng.next();
          words[e][31:24] = {e != 2, 3'(e), e != 0, 3'(e)};
        end
        tries++;
        if (tries == 500) $fatal(1, "no clean entries for the generator search");
      end while (!replay_clean(words, 8, 0, 1'b1));
      foreach (words[e]) stored_word[e] = words[e];
    endfunction

    // A counting copy at boundaries 4 and up misses one crossing, and the
    // header loses its marker one or two crossings later. The copy then leads
    // at most two quiet crossings after the header led the ones before, so
    // the link gives zero cells with the flag until the copy stops, and then
    // locks at its boundary. The misses fall on the first counted crossing
    // and deep in a tie, in the search after reset at LOCK_N 3, and after an
    // input link reset and a lost lock at LOCK_N 1, 2 and 3. Last, one link
    // restarts onto the generator, whose entries miss the copy on the first
    // counted crossing and clear the header two crossings later, on every
    // replay.
    //
    // The payload stays zero during each search, because any other offset
    // that qualifies beside a leader with a run of 1 makes the crossing not
    // quiet.
    task test_lock_copy_miss();
      int        links [$];
      bit [11:0] copies;
      bit [11:0] pattern;
      int        lock_ns [3] = '{1, 2, 3};
      int        link;
      int        lock_n;
      longint    deep;
      longint    target_period;
      copies = copy_links(links);
      u_source.keep_codes = 1'b1;
      u_source.cells.kind = CELLS_ZERO;

      // search after reset
      start_copy_watch();
      for (int i = 0; i < 4; i++) miss_plan(links[i], 3, 2, 1'b0);
      copy_power_up(copies);
      deep = low_read_period(3 + 22) - 5;
      for (int i = 0; i < 4; i++) miss_plan(links[i], deep, 2, 1'b1);
      $display("LOCK_N 3, search after reset: copies miss crossings 2 and %0d, header errors 2 crossings later",
               u_source.crossing_next() + deep - u_source.period_next());
      copy_locked_low_at(deep + 5, copies, "search after reset");
      miss_check("search after reset");
      copy_repeater(lock_ns[0]);
      copy_stop_and_lock(copies, 3, "copies stopped after the search after reset");
      u_source.cells.kind = CELLS_RANDOM;

      for (int round = 0; round < 3; round++) begin
        if (round > 0) copy_lock_n(lock_ns[round]);
        miss_search(links, copies, lock_ns[round], 2 * round, 1'b0);
        miss_search(links, copies, lock_ns[round], 2 * round + 1, 1'b1);
      end

      // restart onto the generator
      do link = rng.range(1, 6); while (copies[link]);
      pattern = 12'd1 << link;
      stored_link = link;
      lock_n = rng.range(1, 3);
      $display("generator on link %0d at LOCK_N %0d", link, lock_n);
      draw_miss_entries();
      for (int e = 0; e < 8; e++) begin
        bit [7:0] data [$];
        data = '{stored_word[e][7:0], stored_word[e][15:8], stored_word[e][23:16], stored_word[e][31:24]};
        write_bytes(pattern_address(e, link), data);
      end
      copy_pattern_commit(pattern, 3, target_period, lock_n, 3, 1'b0);
      claim(pattern, target_period + 1, CLAIM_HELD);
      copy_pattern_applied(target_period);

      // A link that wrongly took the copy would hold it on every second
      // replay only, since it drops the copy on the header's seventh
      // crossing. The read therefore falls a multiple of 16 crossings after
      // T + 3.
      deep = low_read_period(target_period + 30) - 5;
      while (period_tag(deep) != 0) deep++;
      if ((deep - target_period - 3) % 16 != 0) deep += 8;
      miss_note(link, target_period + 3, 2, 1'b0);
      miss_note(link, deep, 2, 1'b1);
      copy_locked_low_at(deep + 5, pattern, "the generator's stream");
      miss_check("the generator's stream");
      copy_mismatches("the generator's stream");
      pattern_read_status();

      // back to the deserializer
      copy_pattern_commit('0, 3, target_period);
      claim(pattern, target_period + 1, CLAIM_HELD);
      claim_search(pattern, target_period + 3);
      copy_pattern_applied(target_period);
      copy_locked(12'hFFF, '0, "back on the deserializer");
      copy_mismatches("back on the deserializer");
      copy_finish("lock_copy_miss");
    endtask

    task run_lock_copy_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "lock_copy":          test_lock_copy();
        "lock_copy_pattern":  test_lock_copy_pattern();
        "lock_copy_error":    test_lock_copy_error();
        "lock_copy_early":    test_lock_copy_early();
        "lock_copy_follower": test_lock_copy_follower();
        "lock_copy_miss":     test_lock_copy_miss();
        default:              found = 1'b0;
      endcase
    endtask
