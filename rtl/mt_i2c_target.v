// I2C target with a 16-bit register pointer that steps after every byte written or read.
// SCL and SDA pass a two-flop synchronizer and a filter that takes a new level only after three
// equal samples, so an edge at the pin in cycle c is acted on in cycle c + 5. A written byte is
// handed to the bank in the next cycle, and a byte to send is taken from it (read_take) one cycle
// after the falling edge that ends the preceding acknowledge. read_ahead announces that take one
// cycle early, so a window can read its RAM row in time. All state is triplicated.
`include "mt_defs.vh"

module mt_i2c_target (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           i2c_scl,
    input  wire                           i2c_sda_in,
    input  wire [      `MT_I2C_LOW_W-1:0] i2c_addr,
    output wire                           i2c_sda_oe,
    output wire [`MT_REGISTER_ADDR_W-1:0] reg_addr,
    output wire                           write_valid,
    output wire [     `MT_REGISTER_W-1:0] write_data,
    input  wire [     `MT_REGISTER_W-1:0] read_data,
    output wire                           read_take,
    output wire                           read_ahead,
    output wire                           upset
);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_ADDR = 3'd1;
  localparam [STATE_W-1:0] S_REG_HI = 3'd2;
  localparam [STATE_W-1:0] S_REG_LO = 3'd3;
  localparam [STATE_W-1:0] S_WRITE = 3'd4;
  localparam [STATE_W-1:0] S_READ = 3'd5;

  localparam ADDR_W = `MT_REGISTER_ADDR_W;
  localparam BYTE_W = `MT_REGISTER_W;
  localparam DEVICE_W = `MT_I2C_DEVICE_W;
  localparam LINE_W = 2;
  localparam LINE_SCL = 1;
  localparam LINE_SDA = 0;
  localparam FILTER_W = 4 * LINE_W;
  localparam SEED_W = 2;
  localparam FLAGS_W = 5;

  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] LAST_BIT = BYTE_W - 1;
  localparam [COUNT_W-1:0] ACK_BIT = BYTE_W;
  localparam [COUNT_W-1:0] FRAME_BITS = BYTE_W + 1;

  wire [DEVICE_W-1:0] device_addr;

  assign device_addr = {`MT_I2C_BASE, i2c_addr};

  // Synchronizer and glitch filter, SCL in bit 1 and SDA in bit 0
  wire [  LINE_W-1:0] line_sync;
  wire [FILTER_W-1:0] filter_reg;
  wire [FILTER_W-1:0] filter_next;
  wire [  LINE_W-1:0] history1_reg;
  wire [  LINE_W-1:0] history2_reg;
  wire [  LINE_W-1:0] line_reg;
  wire [  LINE_W-1:0] line_prev_reg;
  wire [  LINE_W-1:0] line_stable;
  wire [  LINE_W-1:0] line_next;
  wire [FILTER_W-1:0] filter_load;
  wire                filter_mismatch;
  wire [  SEED_W-1:0] seed_reg;
  wire                seed_done;
  wire                seed_mismatch;

  // The synchronizer keeps sampling the pins through reset. Reset to an idle
  // bus, it would turn SDA already low at reset exit into a START.
  mt_sync #(
      .WIDTH(LINE_W)
  ) u_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    ({i2c_scl, i2c_sda_in}),
      .q    (line_sync)
  );

  assign history1_reg = filter_reg[LINE_W-1:0];
  assign history2_reg = filter_reg[2*LINE_W-1:LINE_W];
  assign line_reg = filter_reg[3*LINE_W-1:2*LINE_W];
  assign line_prev_reg = filter_reg[4*LINE_W-1:3*LINE_W];

  assign line_stable = ~(line_sync ^ history1_reg) & ~(history1_reg ^ history2_reg);
  assign line_next = (line_stable & line_sync) | (~line_stable & line_reg);
  assign filter_next = {line_reg, line_next, history1_reg, line_sync};

  // Filter seed
  // Every stage takes the synchronizer output on the two edges after reset,
  // the second time the sample of the last reset edge. A START in the first
  // cycle after reset steps away from that sample, and an earlier one is
  // already inside the seed, so it makes no condition.
  assign seed_done = seed_reg[SEED_W-1];
  assign filter_load = seed_done ? filter_next : {4{line_sync}};

  mt_tmr_reg #(
      .WIDTH(SEED_W)
  ) u_seed (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({seed_reg[SEED_W-2:0], 1'b1}),
      .q       (seed_reg),
      .mismatch(seed_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH      (FILTER_W),
      .RESET_VALUE({FILTER_W{1'b1}})
  ) u_filter (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (filter_load),
      .q       (filter_reg),
      .mismatch(filter_mismatch)
  );

  // Bus conditions
  wire scl;
  wire sda;
  wire scl_rise;
  wire scl_fall;
  wire start_cond;
  wire stop_cond;

  assign scl = line_reg[LINE_SCL];
  assign sda = line_reg[LINE_SDA];
  assign scl_rise = scl & ~line_prev_reg[LINE_SCL];
  assign scl_fall = ~scl & line_prev_reg[LINE_SCL];
  assign start_cond = scl & line_prev_reg[LINE_SCL] & line_prev_reg[LINE_SDA] & ~sda;
  assign stop_cond = scl & line_prev_reg[LINE_SCL] & ~line_prev_reg[LINE_SDA] & sda;

  // Transfer state
  wire [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  wire [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  wire [ BYTE_W-1:0] shift_reg;
  reg  [ BYTE_W-1:0] shift_next;
  wire               ack_reg;
  reg                ack_next;
  wire               rw_reg;
  reg                rw_next;
  wire [ BYTE_W-1:0] addr_hi_reg;
  reg  [ BYTE_W-1:0] addr_hi_next;
  wire [ ADDR_W-1:0] pointer_reg;
  reg  [ ADDR_W-1:0] pointer_next;
  wire               sda_oe_reg;
  reg                sda_oe_next;
  wire               write_valid_reg;
  reg                write_valid_next;
  wire               read_take_reg;
  reg                read_take_next;

  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    shift_next = shift_reg;
    ack_next = ack_reg;
    rw_next = rw_reg;
    addr_hi_next = addr_hi_reg;
    pointer_next = pointer_reg;
    sda_oe_next = sda_oe_reg;
    write_valid_next = 1'b0;
    read_take_next = 1'b0;

    // Byte handed to or taken from the bank
    if (write_valid_reg | read_take_reg) begin
      pointer_next = pointer_reg + 1'b1;
    end
    if (read_take_reg) begin
      shift_next  = read_data;
      sda_oe_next = ~read_data[BYTE_W-1];
    end

    if (start_cond) begin
      state_next  = S_ADDR;
      count_next  = {COUNT_W{1'b0}};
      sda_oe_next = 1'b0;
    end else if (stop_cond) begin
      state_next  = S_IDLE;
      count_next  = {COUNT_W{1'b0}};
      sda_oe_next = 1'b0;
    end else if (state_reg != S_IDLE) begin
      if (scl_rise) begin
        if (count_reg != FRAME_BITS) begin
          count_next = count_reg + 1'b1;
        end

        // Acknowledge clock, the controller answers a byte we sent
        if (count_reg == ACK_BIT) begin
          if (state_reg == S_READ) begin
            ack_next = ~sda;
          end
        end else if ((count_reg < ACK_BIT) & (state_reg != S_READ)) begin
          shift_next = {shift_reg[BYTE_W-2:0], sda};

          // Byte received
          if (count_reg == LAST_BIT) begin
            ack_next = 1'b1;
            case (state_reg)
              S_ADDR: begin
                rw_next = sda;
                if (shift_reg[DEVICE_W-1:0] != device_addr) begin
                  state_next = S_IDLE;
                  ack_next   = 1'b0;
                end
              end
              S_REG_HI: addr_hi_next = {shift_reg[BYTE_W-2:0], sda};
              S_REG_LO: pointer_next = {addr_hi_reg, shift_reg[BYTE_W-2:0], sda};
              default:  write_valid_next = 1'b1;
            endcase
          end
        end
      end else if (scl_fall) begin
        if (count_reg == ACK_BIT) begin
          sda_oe_next = (state_reg != S_READ) & ack_reg;
        end else if (count_reg == FRAME_BITS) begin
          count_next  = {COUNT_W{1'b0}};
          sda_oe_next = 1'b0;
          case (state_reg)
            S_ADDR: begin
              if (rw_reg) begin
                // Keep the acknowledge on SDA until the first bit replaces it
                state_next = S_READ;
                read_take_next = 1'b1;
                sda_oe_next = sda_oe_reg;
              end else begin
                state_next = S_REG_HI;
              end
            end
            S_REG_HI: state_next = S_REG_LO;
            S_REG_LO: state_next = S_WRITE;
            S_READ: begin
              if (ack_reg) begin
                read_take_next = 1'b1;
              end else begin
                state_next = S_IDLE;
              end
            end
            default:  state_next = state_reg;
          endcase
        end else if ((state_reg == S_READ) & (count_reg != {COUNT_W{1'b0}})) begin
          shift_next  = {shift_reg[BYTE_W-2:0], 1'b0};
          sda_oe_next = ~shift_reg[BYTE_W-2];
        end
      end
    end
  end

  // State registers
  wire state_mismatch;
  wire count_mismatch;
  wire shift_mismatch;
  wire flag_mismatch;
  wire addr_hi_mismatch;
  wire pointer_mismatch;

  mt_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (state_next),
      .q       (state_reg),
      .mismatch(state_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (count_next),
      .q       (count_reg),
      .mismatch(count_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(BYTE_W)
  ) u_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (shift_next),
      .q       (shift_reg),
      .mismatch(shift_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(FLAGS_W)
  ) u_flags (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({ack_next, rw_next, sda_oe_next, write_valid_next, read_take_next}),
      .q       ({ack_reg, rw_reg, sda_oe_reg, write_valid_reg, read_take_reg}),
      .mismatch(flag_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(BYTE_W)
  ) u_addr_hi (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (addr_hi_next),
      .q       (addr_hi_reg),
      .mismatch(addr_hi_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(ADDR_W)
  ) u_pointer (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (pointer_next),
      .q       (pointer_reg),
      .mismatch(pointer_mismatch)
  );

  // Outputs
  // SDA is let go as soon as reset is asserted, without waiting for a clock edge.
  assign i2c_sda_oe = sda_oe_reg & rst_n;
  assign reg_addr = pointer_reg;
  assign write_valid = write_valid_reg;
  assign write_data = shift_reg;
  assign read_take = read_take_reg;
  assign read_ahead = read_take_next;

  assign upset = filter_mismatch | seed_mismatch | state_mismatch | count_mismatch | shift_mismatch |
      flag_mismatch | addr_hi_mismatch | pointer_mismatch;

endmodule
