// Front end, deserializers, fast commands and strobes of the twelve input links
`timescale 1ns / 1ps
`include "mt_defs.vh"

module mt_link_source (
    input  bit                                 clk,
    input  longint                             cycle,
    output logic [`MT_IN_LINKS*`MT_LINK_W-1:0] link_data,
    output logic                               link_strobe,
    output logic [            `MT_FCMD_W-1:0]  fast_cmd,
    output logic                               watch_en
);
  import mt_tb_pkg::*;

  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINKS = `MT_IN_LINKS;
  localparam int CROSSINGS = `MT_CROSSINGS;
  localparam int WORDS_W = LINKS * `MT_LINK_W;

  typedef struct packed {
    bit                  watch;
    bit [`MT_FCMD_W-1:0] fcmd;
    bit [WORDS_W-1:0]    words;
  } strobe_t;

  // One 40 MHz period of the front end
  typedef struct {
    longint           number;
    longint           base;
    int               shift;
    slot_kind_e       kind;
    int               extra_phase;
    bit [7:0]         fcmd;
    int               fe_count;
    int               crossing;
    bit               steady;
    bit               clean;
    bit [WORDS_W-1:0] aligned;
  } period_t;

  // Settings the tests change
  bit          running = 1'b0;
  int          shift = 0;
  int          fe_delay = 0;
  bit          bc0_at_wrap = 1'b0;
  int          slip [LINKS];
  link_state_e link_state [LINKS];
  slot_kind_e  slot_plan [longint];
  int          extra_phase_plan [longint];
  bit [7:0]    fcmd_plan [longint];
  bit [7:0]    fcmd_queue [$];
  int          shift_plan [longint];
  mt_cell_source cells;
  // Charge codes of every period, by period number, while keep_codes is set
  bit          keep_codes = 1'b0;
  bit [`MT_CELLS*`MT_CODE_W-1:0] codes_of [longint];
  // Links whose cell 4j carries a copy of the header in code bits 6:3, and
  // the periods in which the copy of a link loses its marker
  bit [LINKS-1:0] header_copy = '0;
  bit [LINKS-1:0] header_copy_gap [longint];

  // Own state
  tb_rng       data_rng;
  tb_rng       junk_rng;
  longint      grid;
  period_t     current;
  period_t     ahead;
  period_t     last_out;
  longint      last_shift_change = -100;
  bit          crst_sent [longint];
  longint      reset_start = -1;
  longint      first_after_reset = 0;
  int          lock_state = 0;
  strobe_t     events [longint];
  bit [31:0]   last_word [LINKS];
  int          last_slip [LINKS];
  bit          last_alive [LINKS];
  int          crossing_at_phase0 [longint];
  longint      clean_strobe_of [int];

  function automatic void init(int unsigned seed);
    tb_rng rng;
    rng      = new(seed, 11);
    data_rng = new(seed, 12);
    junk_rng = new(seed, 13);
    cells    = new(data_rng);
    foreach (slip[j]) slip[j] = rng.range(0, 31);
    foreach (link_state[j]) link_state[j] = LINK_ALIVE;
    foreach (last_alive[j]) last_alive[j] = 1'b0;
    current.fe_count = rng.range(0, CROSSINGS - 1);
    current.crossing = -1;
    link_data   = '0;
    link_strobe = 1'b0;
    fast_cmd    = '0;
    watch_en    = 1'b0;
  endfunction

  // First normal strobe of the run at first_strobe
  function automatic void start(longint first_strobe);
    period_t first;
    grid = first_strobe - shift;
    first = current;
    first.number = -1;
    plan(current, first, 0);
    running = 1'b1;
  endfunction

  // Reset in cycles c0 to c1 - 1. A reset that cuts an I2C transfer is known
  // only a few cycles ahead, after the periods whose strobes fall in or just
  // after it were planned, so those periods take their lock step again.
  function automatic void plan_reset(longint c0, longint c1);
    reset_start = c0;
    first_after_reset = c1 + 2;
    if (!running) return;
    if (last_out.base + last_out.shift >= c0) begin
      forget_crossing(last_out);
      lock_step(last_out, -1);
      set_watch(last_out);
      note_crossing(last_out);
      lock_step(current, last_out.crossing);
    end else if (current.base + current.shift >= c0) begin
      lock_step(current, last_out.crossing);
    end
  endfunction

  // Next period to be put out and the block's crossing number for it
  function automatic longint period_next();
    return current.number;
  endfunction

  function automatic int crossing_next();
    return current.crossing;
  endfunction

  function automatic longint phase0_of(longint number);
    return grid + SLOT * number + shift;
  endfunction

  function automatic int crossing_at(longint phase0);
    return crossing_at_phase0.exists(phase0) ? crossing_at_phase0[phase0] : -1;
  endfunction

  function automatic longint clean_strobe(int crossing);
    return clean_strobe_of.exists(crossing) ? clean_strobe_of[crossing] : -1;
  endfunction

  // Next period whose crossing number is n, with plain counting from now on
  function automatic longint period_of_crossing(int n);
    longint from;
    from = current.number;
    return from + (n - current.crossing + 2 * CROSSINGS) % CROSSINGS;
  endfunction

  function automatic void plan(ref period_t p, input period_t previous, input longint number);
    bit [6:0] codes [`MT_CELLS];
    bit phase0_strobe;

    p.number = number;
    p.base = grid + SLOT * number;
    if (shift_plan.exists(number)) begin
      shift = shift_plan[number];
      shift_plan.delete(number);
      last_shift_change = number;
    end
    p.shift = shift;
    p.kind = slot_plan.exists(number) ? slot_plan[number] : SLOT_NORMAL;
    p.extra_phase = extra_phase_plan.exists(number) ? extra_phase_plan[number] : 0;
    p.steady = number - last_shift_change > 6;
    phase0_strobe = p.kind == SLOT_NORMAL || p.kind == SLOT_DOUBLED;

    // fast command and the block's crossing number
    if (fcmd_plan.exists(number)) p.fcmd = fcmd_plan[number];
    else if (phase0_strobe && fcmd_queue.size() > 0) p.fcmd = fcmd_queue.pop_front();
    else if (bc0_at_wrap && lock_state == 2 && previous.crossing == CROSSINGS - 1) p.fcmd = `MT_FCMD_CROSSING_RESET;
    else p.fcmd = `MT_FCMD_IDLE;
    lock_step(p, previous.crossing);

    // front end: its own counter follows the crossing resets it is sent
    if (p.fcmd == `MT_FCMD_CROSSING_RESET) crst_sent[number] = 1'b1;
    if (crst_sent.exists(number - fe_delay)) begin
      p.fe_count = 0;
      crst_sent.delete(number - fe_delay);
    end else begin
      p.fe_count = (previous.fe_count + 1) % CROSSINGS;
    end

    cells.start_period(number);
    cells.fill(codes);
    for (int j = 0; j < LINKS; j++) begin
      if (!header_copy[j]) continue;
      codes[4*j][6:3] = {1'b1, 3'(p.fe_count)};
      if (header_copy_gap.exists(number) && header_copy_gap[number][j]) codes[4*j][6] = 1'b0;
    end
    if (keep_codes) foreach (codes[i]) codes_of[number][`MT_CODE_W*i+:`MT_CODE_W] = codes[i];
    for (int j = 0; j < LINKS; j++)
      p.aligned[32*j+:32] = {1'b1, 3'(p.fe_count), codes[4*j], codes[4*j+1], codes[4*j+2], codes[4*j+3]};
  endfunction

  // The block's time base: after reset the first strobe locks it and the
  // next period is crossing 0
  function automatic void lock_step(ref period_t p, input int previous_crossing);
    longint strobe_cycle;
    bit phase0_strobe;
    strobe_cycle = p.base + p.shift;
    phase0_strobe = p.kind == SLOT_NORMAL || p.kind == SLOT_DOUBLED;
    if (reset_start >= 0 && strobe_cycle >= reset_start) begin
      lock_state  = 0;
      reset_start = -1;
    end
    p.crossing = -1;
    if (strobe_cycle >= first_after_reset) begin
      case (lock_state)
        0: if (p.kind != SLOT_MISSING) lock_state = 1;
        1: begin
          lock_state = 2;
          p.crossing = 0;
        end
        default: begin
          if (phase0_strobe && p.fcmd == `MT_FCMD_CROSSING_RESET) p.crossing = 0;
          else p.crossing = (previous_crossing + 1) % CROSSINGS;
        end
      endcase
    end
    p.clean = p.kind == SLOT_NORMAL && p.crossing >= 0 && p.steady;
  endfunction

  function automatic bit [WORDS_W-1:0] deserialize(period_t p, period_t next);
    bit [WORDS_W-1:0] words;
    bit [63:0] stream;
    for (int j = 0; j < LINKS; j++) begin
      case (link_state[j])
        LINK_DEAD_ZERO:   words[32*j+:32] = 32'd0;
        LINK_DEAD_RANDOM: words[32*j+:32] = data_rng.next();
        default: begin
          stream = {p.aligned[32*j+:32], next.aligned[32*j+:32]};
          words[32*j+:32] = stream[63-slip[j]-:32];
          stream = {last_word[j], words[32*j+:32]};
          if (last_alive[j] && last_slip[j] == slip[j])
            assert (stream[31+slip[j]-:32] == p.aligned[32*j+:32])
            else $fatal(1, "deserializer model: link %0d loses its aligned word", j);
        end
      endcase
      last_word[j]  = words[32*j+:32];
      last_slip[j]  = slip[j];
      last_alive[j] = link_state[j] == LINK_ALIVE;
    end
    return words;
  endfunction

  function automatic void put_out(period_t p, period_t next);
    strobe_t normal;
    strobe_t extra;
    longint strobe_cycle;
    strobe_cycle = p.base + p.shift;
    normal.watch = p.crossing >= 0;
    normal.fcmd  = p.fcmd;
    normal.words = deserialize(p, next);
    case (p.kind)
      SLOT_NORMAL: events[strobe_cycle] = normal;
      SLOT_OFF_PHASE: begin
        normal.fcmd = `MT_FCMD_IDLE;
        events[strobe_cycle+p.extra_phase] = normal;
      end
      SLOT_DOUBLED: begin
        extra.watch = normal.watch;
        extra.fcmd  = data_rng.next();
        for (int j = 0; j < LINKS; j++) extra.words[32*j+:32] = data_rng.next();
        events[strobe_cycle] = normal;
        events[strobe_cycle+p.extra_phase] = extra;
      end
      default: ;
    endcase
    note_crossing(p);
  endfunction

  // Crossing numbers of the strobes put out
  function automatic void note_crossing(period_t p);
    longint strobe_cycle;
    strobe_cycle = p.base + p.shift;
    if (p.crossing >= 0) crossing_at_phase0[strobe_cycle] = p.crossing;
    if (p.crossing >= 0) begin
      if (p.clean) clean_strobe_of[p.crossing] = strobe_cycle;
      else clean_strobe_of.delete(p.crossing);
    end
  endfunction

  function automatic void forget_crossing(period_t p);
    longint strobe_cycle;
    strobe_cycle = p.base + p.shift;
    crossing_at_phase0.delete(strobe_cycle);
    if (p.crossing >= 0 && clean_strobe_of.exists(p.crossing) && clean_strobe_of[p.crossing] == strobe_cycle)
      clean_strobe_of.delete(p.crossing);
  endfunction

  // Watch flag of the strobes of a period already put out
  function automatic void set_watch(period_t p);
    longint strobe_cycle;
    strobe_cycle = p.base + p.shift;
    if (events.exists(strobe_cycle)) events[strobe_cycle].watch = p.crossing >= 0;
    if (p.kind != SLOT_NORMAL && events.exists(strobe_cycle + p.extra_phase))
      events[strobe_cycle+p.extra_phase].watch = p.crossing >= 0;
  endfunction

  function automatic string strobe_record(longint at, strobe_t s);
    string text;
    text = $sformatf("strobe %0d %02h", at, s.fcmd);
    for (int j = 0; j < LINKS; j++) text = {text, $sformatf(" %08h", s.words[32*j+:32])};
    return text;
  endfunction

  // Periods are planned one ahead, because a word at a slip needs the next
  // word. Planning runs at the rising edge, so that settings the tests change
  // at a falling edge are taken in the same cycle in both passes.
  always @(posedge clk) begin
    if (running && cycle >= current.base - 8) begin
      plan(ahead, current, current.number + 1);
      put_out(current, ahead);
      last_out = current;
      current  = ahead;
    end
  end

  always @(negedge clk) begin
    strobe_t   s;
    bit [31:0] junk;
    junk = junk_rng.next();
    if (events.exists(cycle)) begin
      s = events[cycle];
      events.delete(cycle);
      link_strobe <= 1'b1;
      link_data   <= s.words;
      fast_cmd    <= s.fcmd;
      watch_en    <= s.watch;
      tb_log.stim(strobe_record(cycle, s));
    end else begin
      link_strobe <= 1'b0;
      link_data   <= {LINKS{junk}};
      fast_cmd    <= junk[7:0];
      watch_en    <= 1'b0;
    end
  end

endmodule
