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
  // cycle. A bit with rise_at set holds SCL low until that cycle.
  task automatic clock_bit(input bit drive, input bit value, input longint rise_at, input note_e note,
                           input int address, input bit [7:0] data, output logic sampled);
    int   change;
    logic first;
    bit   stable;
    change = rng.range(DATA_GAP, PHASE - DATA_GAP);
    tick(change);
    sda_pull = drive && !value;
    if (rise_at >= 0) begin
      if (rise_at < cycle + DATA_GAP) $fatal(1, "I2C: a bit cannot rise at cycle %0d (now %0d)", rise_at, cycle);
      wait_cycle(rise_at);
    end else begin
      tick(PHASE - change);
    end

    scl = 1'b1;
    if (note == NOTE_WRITE) tb_log.stim($sformatf("i2c_write %0d %0d %0d", cycle, address, data));
    stable  = 1'b1;
    first   = sda;
    sampled = sda;
    for (int i = 0; i < PHASE; i++) begin
      if (sda !== first) stable = 1'b0;
      if (i == PHASE / 2) sampled = sda;
      tick(1);
    end
    scl = 1'b0;

    if (note == NOTE_READ) begin
      read_cycle = cycle;
      tb_log.stim($sformatf("i2c_read %0d %0d", cycle, address));
    end
    if (check_acks && !stable)
      tb_log.error($sformatf("I2C: SDA changed while SCL was high, before cycle %0d", cycle));
    if (check_acks && drive && value && sampled !== 1'b1)
      tb_log.error($sformatf("I2C: the target held SDA during a released bit, before cycle %0d", cycle));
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

  // START from an idle bus (SDA falls in cycle start_at if set) or a repeated START
  task automatic start_condition(input longint start_at);
    if (scl) begin
      wait_cycle(idle_since + PHASE);
      if (start_at >= 0) begin
        if (start_at < cycle) $fatal(1, "I2C: START asked for cycle %0d, now %0d", start_at, cycle);
        wait_cycle(start_at);
      end
      sda_pull = 1'b1;
      tick(CONDITION_GAP);
      scl = 1'b0;
    end else begin
      tick(DATA_GAP);
      sda_pull = 1'b0;
      tick(PHASE - DATA_GAP);
      scl = 1'b1;
      tick(CONDITION_GAP);
      sda_pull = 1'b1;
      tick(PHASE - CONDITION_GAP);
      scl = 1'b0;
    end
  endtask

  task automatic stop_condition();
    tick(DATA_GAP);
    sda_pull = 1'b1;
    tick(PHASE - DATA_GAP);
    scl = 1'b1;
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
        r.done = 1'b1;
      end
    end
  end

endmodule
