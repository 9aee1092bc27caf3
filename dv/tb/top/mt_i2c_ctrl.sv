// I2C controller model at the target's minimum timing
`timescale 1ns / 1ps
`include "mt_defs.vh"

module mt_i2c_ctrl (
    input  bit     clk,
    input  longint cycle,
    input  logic   sda,
    output bit     scl,
    output bit     sda_pull
);
  import mt_tb_pkg::*;

  localparam int PHASE = `MT_I2C_MIN_PHASE;
  localparam int DATA_GAP = 4;
  localparam int CONDITION_GAP = 8;
  localparam int GLITCH_MAX = 2;
  localparam int ACK_BIT = 8;

  typedef enum int {
    NOTE_NONE,
    NOTE_WRITE,
    NOTE_READ
  } note_e;

  bit            check_acks = 1'b0;
  bit [6:0]      device;
  int            pointer = -1;
  longint        idle_since = 0;
  longint        read_cycle;
  tb_rng         rng;
  mt_i2c_request requests [$];

  // Scripted transactions. A reset cut (reset_cycle, set in the cycle SCL
  // rises for the step's reset_bit, or falls for its reset_low_bit) mutes the
  // controller: no stimulus records and no checked acknowledge from then on,
  // and the target must leave SDA alone. A START from answer_from on, which
  // the test sets to the first cycle after that reset, ends the mute.
  i2c_timing_e   timing = I2C_TIMING_RANDOM;
  i2c_glitch_e   glitch = GLITCH_NONE;
  bit            cut_here = 1'b0;
  bit            cut_low_here = 1'b0;
  bit            muted = 1'b0;
  bit            read_noted = 1'b0;
  longint        reset_cycle = -1;
  longint        answer_from = -1;
  longint        script_start_at = -1;
  longint        start_fell = -1;

  // A data byte cut after seven bits, which the next STOP or START completes
  bit            byte_open = 1'b0;
  int            open_address;
  bit [7:0]      open_value;

  // SCL as the bus means it, without glitches, and the cycle of its last
  // fall, for the testbench's watch on the target's timing
  bit            scl_level = 1'b1;
  longint        scl_fell = -1;
  bit            watch_target = 1'b0;

  initial begin
    scl      = 1'b1;
    sda_pull = 1'b0;
  end

  function automatic void init(int unsigned seed, bit [2:0] address_low, bit check);
    rng        = new(seed, 21);
    device     = {`MT_I2C_BASE, address_low};
    check_acks = check;
  endfunction

  // Cycles from the START of a read to the end of its device address
  // acknowledge, when the bus is idle at the START
  function automatic int read_ack_delay();
    return CONDITION_GAP + (3 * 9 + 1 + 9) * 2 * PHASE;
  endfunction

  function automatic void set_scl(bit level);
    scl       = level;
    scl_level = level;
    if (!level) scl_fell = cycle;
  endfunction

  task automatic tick(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_cycle(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  function automatic void expect_ack(bit acked, string what);
    if (check_acks && !acked) tb_log.error($sformatf("I2C: %s not acknowledged (cycle %0d)", what, cycle));
  endfunction

  // One bit, entered in the first cycle of SCL low and left in the next such
  // cycle. A bit with rise_at set holds SCL low until that cycle. A bit with a
  // glitch gets phases of three minimums and the pulse in the middle of one.
  task automatic clock_bit(input bit drive, input bit value, input longint rise_at, input note_e note,
                           input int address, input bit [7:0] data, output logic sampled);
    int   change;
    int   low;
    int   high;
    int   pulse;
    int   pulse_at;
    logic first;
    bit   stable;
    bit   cut;

    // Phases and the SDA change
    low   = PHASE;
    high  = PHASE;
    pulse = 0;
    if (glitch != GLITCH_NONE) begin
      low   = 3 * PHASE;
      high  = 3 * PHASE;
      pulse = rng.range(1, GLITCH_MAX);
    end else if (timing == I2C_TIMING_SLOW) begin
      low  = rng.range(PHASE, 3 * PHASE);
      high = rng.range(PHASE, 3 * PHASE);
    end
    if (glitch == GLITCH_SCL_LOW) change = DATA_GAP;
    else if (timing == I2C_TIMING_LIMITS) change = rng.chance(50) ? DATA_GAP : low - DATA_GAP;
    else change = rng.range(DATA_GAP, low - DATA_GAP);
    pulse_at = high / 2 + 6;

    // SCL low
    if (cut_low_here) begin
      reset_cycle  = cycle;
      muted        = 1'b1;
      cut_low_here = 1'b0;
    end
    tick(change);
    sda_pull = drive && !value;
    if (rise_at >= 0) begin
      if (rise_at < cycle + DATA_GAP) $fatal(1, "I2C: a bit cannot rise at cycle %0d (now %0d)", rise_at, cycle);
      wait_cycle(rise_at);
    end else if (glitch == GLITCH_SCL_LOW) begin
      tick(low / 2 - change);
      scl = 1'b1;
      tick(pulse);
      scl = 1'b0;
      tick(low - low / 2 - pulse);
    end else begin
      tick(low - change);
    end

    // SCL high
    set_scl(1'b1);
    cut = cut_here;
    if (cut) begin
      reset_cycle = cycle;
      muted       = 1'b1;
      cut_here    = 1'b0;
    end
    if (note == NOTE_WRITE && !muted) tb_log.stim($sformatf("i2c_write %0d %0d %0d", cycle, address, data));
    stable  = 1'b1;
    first   = sda;
    sampled = sda;
    for (int i = 0; i < high; i++) begin
      if (glitch == GLITCH_SCL_HIGH && i == pulse_at) scl = 1'b0;
      if (glitch == GLITCH_SCL_HIGH && i == pulse_at + pulse) scl = 1'b1;
      if (glitch == GLITCH_SDA && drive && (i == pulse_at || i == pulse_at + pulse)) sda_pull = !sda_pull;
      if (sda !== first && !(glitch == GLITCH_SDA && drive && i >= pulse_at && i <= pulse_at + pulse)) stable = 1'b0;
      if (i == high / 2) sampled = sda;
      tick(1);
    end
    set_scl(1'b0);

    if (note == NOTE_READ && !muted) begin
      read_cycle = cycle;
      read_noted = 1'b1;
      tb_log.stim($sformatf("i2c_read %0d %0d", cycle, address));
    end
    if (check_acks && !stable && !cut)
      tb_log.error($sformatf("I2C: SDA changed while SCL was high, before cycle %0d", cycle));
    if (check_acks && drive && value && sampled !== 1'b1)
      tb_log.error($sformatf("I2C: the target held SDA during a released bit, before cycle %0d", cycle));
    if (check_acks && muted && !drive && sampled !== 1'b1)
      tb_log.error($sformatf("I2C: the target drove SDA after a reset cut the transfer, before cycle %0d", cycle));
  endtask

  // A byte and the acknowledge bit after it
  task automatic send_byte(input bit [7:0] value, input longint last_rise_at, input note_e note,
                           input int address, input string what);
    logic seen;
    for (int i = 7; i >= 0; i--)
      clock_bit(1'b1, value[i], (i == 0) ? last_rise_at : -1, (i == 0 && note == NOTE_WRITE) ? NOTE_WRITE : NOTE_NONE,
                address, value, seen);
    clock_bit(1'b0, 1'b1, -1, (note == NOTE_READ) ? NOTE_READ : NOTE_NONE, address, 8'h00, seen);
    expect_ack(seen === 1'b0, what);
  endtask

  task automatic receive_byte(input bit more, input int next_address, output logic [7:0] value);
    logic seen;
    for (int i = 7; i >= 0; i--) begin
      clock_bit(1'b0, 1'b1, -1, NOTE_NONE, 0, 8'h00, seen);
      value[i] = seen;
    end
    clock_bit(1'b1, !more, -1, more ? NOTE_READ : NOTE_NONE, next_address, 8'h00, seen);
  endtask

  // The rise of SCL before a STOP or repeated START clocks the eighth bit of
  // a byte cut after seven, which makes that byte whole.
  function automatic void close_byte(bit last_bit);
    if (byte_open && !muted)
      tb_log.stim($sformatf("i2c_write %0d %0d %0d", cycle, open_address, {open_value[7:1], last_bit}));
    byte_open = 1'b0;
  endfunction

  // The target must leave SDA alone while SCL is high for a condition.
  function automatic void expect_released(string what);
    if (check_acks && sda !== 1'b1)
      tb_log.error($sformatf("I2C: the target held SDA low at a %s (cycle %0d)", what, cycle));
  endfunction

  // START from an idle bus (SDA falls in cycle start_at if set) or a repeated START
  task automatic start_condition(input longint start_at);
    if (scl_level) begin
      wait_cycle(idle_since + PHASE);
      if (start_at >= 0) begin
        if (start_at < cycle) $fatal(1, "I2C: START asked for cycle %0d, now %0d", start_at, cycle);
        wait_cycle(start_at);
      end
      expect_released("START from an idle bus");
      sda_pull   = 1'b1;
      start_fell = cycle;
      tick(CONDITION_GAP);
      set_scl(1'b0);
    end else begin
      tick(DATA_GAP);
      sda_pull = 1'b0;
      tick(PHASE - DATA_GAP);
      set_scl(1'b1);
      close_byte(1'b1);
      tick(CONDITION_GAP);
      expect_released("repeated START");
      sda_pull   = 1'b1;
      start_fell = cycle;
      tick(PHASE - CONDITION_GAP);
      set_scl(1'b0);
    end
  endtask

  task automatic stop_condition();
    tick(DATA_GAP);
    sda_pull = 1'b1;
    tick(PHASE - DATA_GAP);
    set_scl(1'b1);
    close_byte(1'b0);
    tick(CONDITION_GAP);
    sda_pull = 1'b0;
    idle_since = cycle;
  endtask

  // Writes auto-increment. The last byte's last bit may be held back so that
  // SCL rises for it in the requested cycle.
  task automatic execute(mt_i2c_request r);
    bit [7:0]   other;
    logic [7:0] value;
    longint     taken;
    int         address;

    timing = r.timing;
    if (r.kind == I2C_SCRIPT) begin
      read_noted      = 1'b0;
      script_start_at = r.start_at;
      foreach (r.steps[i]) run_step(r.steps[i]);
      if (byte_open) $fatal(1, "I2C: a script ends inside a byte");
      if (r.pointer_after >= 0) pointer = r.pointer_after;
      glitch     = GLITCH_NONE;
      muted      = 1'b0;
      read_noted = 1'b0;
      return;
    end

    start_condition(r.start_at);
    if (r.kind == I2C_PROBE) begin
      other = {device ^ (7'd1 << rng.range(0, 6)), 1'b0};
      for (int i = 7; i >= 0; i--) clock_bit(1'b1, other[i], -1, NOTE_NONE, 0, 8'h00, value[0]);
      clock_bit(1'b0, 1'b1, -1, NOTE_NONE, 0, 8'h00, value[0]);
      if (check_acks && value[0] !== 1'b1)
        tb_log.error($sformatf("I2C: address %02h of another device acknowledged", other[7:1]));
      stop_condition();
      return;
    end

    address = (r.kind == I2C_READ_CURRENT) ? pointer : r.address;
    if (r.kind != I2C_READ_CURRENT) begin
      send_byte({device, 1'b0}, -1, NOTE_NONE, 0, "device address (write)");
      send_byte(8'(address >> 8), -1, NOTE_NONE, 0, "register address high byte");
      send_byte(8'(address), -1, NOTE_NONE, 0, "register address low byte");
    end

    if (r.kind == I2C_WRITE) begin
      foreach (r.data[i])
        send_byte(r.data[i], (i == r.data.size() - 1) ? r.last_rise_at : -1, NOTE_WRITE, (address + i) % 65536,
                  $sformatf("data byte for %04h", (address + i) % 65536));
      pointer = (address + r.data.size()) % 65536;
    end else begin
      if (r.kind == I2C_READ) start_condition(-1);
      send_byte({device, 1'b1}, -1, NOTE_READ, address, "device address (read)");
      r.first_read_cycle = read_cycle;
      r.data.delete();
      for (int i = 0; i < r.count; i++) begin
        taken = read_cycle;
        receive_byte(i < r.count - 1, (address + i + 1) % 65536, value);
        r.data.push_back(value);
        if (check_acks) tb_log.check_read(taken, (address + i) % 65536, value);
      end
      pointer = (address + r.count) % 65536;
    end
    stop_condition();
  endtask

  // One step of a scripted transaction
  task automatic run_step(mt_i2c_step step);
    logic [7:0] value;
    logic       seen;
    bit [7:0]   known;
    longint     taken;
    bit         noted;

    case (step.kind)
      STEP_START: begin
        start_condition(script_start_at);
        script_start_at = -1;
        if (muted && answer_from >= 0 && start_fell >= answer_from) muted = 1'b0;
      end
      STEP_STOP: stop_condition();

      STEP_SEND, STEP_BITS: begin
        glitch = step.glitch;
        for (int i = 7; i > 7 - step.bits; i--) begin
          cut_here     = step.reset_bit == i;
          cut_low_here = step.reset_low_bit == i;
          clock_bit(1'b1, step.value[i], -1, (i == 0 && step.address >= 0) ? NOTE_WRITE : NOTE_NONE,
                    step.address, step.value, seen);
        end
        if (step.kind == STEP_BITS && step.bits == 7 && step.address >= 0) begin
          byte_open    = 1'b1;
          open_address = step.address;
          open_value   = step.value;
        end
        if (step.kind == STEP_SEND) begin
          cut_here     = step.reset_bit == ACK_BIT;
          cut_low_here = step.reset_low_bit == ACK_BIT;
          clock_bit(1'b0, 1'b1, -1, (step.read_address >= 0) ? NOTE_READ : NOTE_NONE, step.read_address, 8'h00,
                    seen);
          if (step.ack == 1) expect_ack(seen === 1'b0, $sformatf("byte %02h", step.value));
          if (step.ack == 0 && check_acks && seen !== 1'b1)
            tb_log.error($sformatf("I2C: byte %02h acknowledged where no acknowledge is due (cycle %0d)", step.value,
                                   cycle));
        end
        glitch = GLITCH_NONE;
      end

      STEP_RECEIVE: begin
        glitch     = step.glitch;
        noted      = read_noted;
        taken      = read_cycle;
        read_noted = 1'b0;
        known      = 8'h00;
        for (int i = 7; i >= 0; i--) begin
          cut_here     = step.reset_bit == i;
          cut_low_here = step.reset_low_bit == i;
          clock_bit(1'b0, 1'b1, -1, NOTE_NONE, 0, 8'h00, seen);
          value[i] = seen;
          known[i] = !muted;
        end
        cut_here     = step.reset_bit == ACK_BIT;
        cut_low_here = step.reset_low_bit == ACK_BIT;
        clock_bit(1'b1, !step.more, -1, (step.read_address >= 0) ? NOTE_READ : NOTE_NONE, step.read_address, 8'h00,
                  seen);
        if (check_acks && noted && known == 8'hFF) tb_log.check_read(taken, step.address, value);
        else if (check_acks && noted) tb_log.check_read_bits(taken, step.address, value, known);
        else if (check_acks && !muted && value !== 8'hFF)
          tb_log.error($sformatf("I2C: the target drove %02h in a byte that no read asked for (cycle %0d)", value,
                                 cycle));
        glitch = GLITCH_NONE;
      end

      default: $fatal(1, "I2C: unknown step");
    endcase
  endtask

  // Requests are taken at a rising edge and served from the next falling
  // edge, so the cycle a transaction starts in never depends on process order.
  initial begin
    mt_i2c_request r;
    forever begin
      @(posedge clk);
      if (requests.size() > 0) begin
        r = requests.pop_front();
        if (r.kind == I2C_READ_CURRENT && pointer < 0)
          $fatal(1, "I2C: current-address read with no address accessed before");
        @(negedge clk);
        execute(r);
        timing = I2C_TIMING_RANDOM;
        r.done = 1'b1;
      end
    end
  end

endmodule
