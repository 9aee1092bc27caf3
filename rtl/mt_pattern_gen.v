`include "mt_defs.vh"

// Pattern generator. In each token's slot we read one entry of the pattern memory, for the
// crossing two ahead, into a staging entry (B); at the capture the older staged entry (A) takes
// its place, so A and B hold the entries of this capture's crossing and the next one. The slip cuts
// the generated word from both, and every captured word carries failure bits for parity and for
// an entry staged for another crossing number. Software reaches the memory through a byte window,
// whose writes are read-modify-writes of the data row and of the entry's parity row.
module mt_pattern_gen (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [                    `MT_L:0] tok_valid,
    input  wire [             `MT_CNUM_W-1:0] cnum_next,
    input  wire                               tok_crossing_reset,
    input  wire                               s_link_strobe,
    input  wire [           `MT_IN_LINKS-1:0] cfg_pattern_source,
    input  wire [   `MT_PATTERN_LENGTH_W-1:0] cfg_pattern_length,
    input  wire [     `MT_PATTERN_SLIP_W-1:0] cfg_pattern_slip,
    input  wire                               cfg_pattern_header,
    input  wire [                        3:0] cfg_pattern_tag_offset,
    input  wire                               pattern_copy,
    input  wire [           `MT_IN_LINKS-1:0] pattern_restart,
    input  wire                               pattern_win_read,
    input  wire                               pattern_win_write,
    input  wire [                        9:0] pattern_win_addr,
    input  wire [                        7:0] pattern_win_wdata,
    output wire [                        7:0] pattern_win_rdata,
    output wire                               gen_error_event,
    output wire                               pattern_upset,
    output wire [`MT_IN_LINKS*`MT_LINK_W-1:0] gen_word,
    output wire [           `MT_IN_LINKS-1:0] gen_fail_high,
    output wire [           `MT_IN_LINKS-1:0] gen_fail_low,
    output wire [           `MT_IN_LINKS-1:0] gen_parity_fail,
    output wire [           `MT_IN_LINKS-1:0] gen_predict_fail,
    output wire [           `MT_IN_LINKS-1:0] pattern_restart_link
);

  localparam LINKS = `MT_IN_LINKS;
  localparam WORD_W = `MT_LINK_W;
  localparam ENTRY_BITS = LINKS * WORD_W;
  localparam CNUM_W = `MT_CNUM_W;
  localparam [CNUM_W-1:0] CNUM_LAST = `MT_CROSSINGS - 1;
  localparam [CNUM_W-1:0] AHEAD = `MT_PATTERN_READ_AHEAD;
  localparam [CNUM_W-1:0] AHEAD_WRAP = `MT_CROSSINGS - `MT_PATTERN_READ_AHEAD;
  localparam ENTRY_W = `MT_PATTERN_ENTRY_W;
  localparam ROW_W = `MT_PATTERN_ROW_W;
  localparam ROWS = `MT_PATTERN_ROWS;
  localparam ADDR_W = `MT_PATTERN_ROW_ADDR_W;
  localparam DATA_ROWS = `MT_PATTERN_DATA_ROWS;
  localparam [2:0] PARITY_ROW = `MT_PATTERN_PARITY_ROW;
  localparam TAG_W = `MT_TAG_W;
  localparam TAG_LO = 28;
  localparam integer CROSSINGS = `MT_CROSSINGS;
  localparam [TAG_W-1:0] TAG_WRAP_STEP = CROSSINGS[TAG_W-1:0];
  localparam BYTE_W = 8;

  // Token positions of the slot's steps
  localparam POS_CAPTURE = `MT_TP_CAPTURE;
  localparam POS_TARGET = 1;
  localparam POS_ENTRY = 2;
  localparam POS_PARITY_READ = 3;
  localparam POS_ROW_READ = 4;
  localparam POS_PARITY_TAKE = POS_PARITY_READ + 1;
  localparam POS_ROW_TAKE = POS_ROW_READ + 1;
  localparam POS_WORD = `MT_SLOT_CYCLES - 1;
  localparam POS_COUNT = `MT_TP_GEN_COUNT;
  localparam POS_RESTART = `MT_TP_ALIGN_CFG;

  // Crossing number of the token and the one two ahead
  reg  [CNUM_W-1:0] number_reg;
  reg  [CNUM_W-1:0] target_reg;
  reg  [CNUM_W-1:0] target_pred_reg;
  wire [CNUM_W-1:0] token_number;

  assign token_number = tok_crossing_reset ? {CNUM_W{1'b0}} : cnum_next;

  always @(posedge clk) begin
    if (tok_valid[POS_CAPTURE]) begin
      number_reg <= token_number;
    end
  end

  always @(posedge clk) begin
    if (tok_valid[POS_TARGET]) begin
      target_reg      <= (number_reg >= AHEAD_WRAP) ? number_reg - AHEAD_WRAP : number_reg + AHEAD;
      target_pred_reg <= (number_reg == CNUM_LAST) ? {CNUM_W{1'b0}} : number_reg + 1'b1;
    end
  end

  // Entry, header tag and ownership of the slot
  // They are taken at position 2, after the copy in cycle 1 of a target token, so the slot of
  // the target token already reads with the new settings.
  reg  [ENTRY_W-1:0] length_mask;
  reg  [ENTRY_W-1:0] entry_reg;
  reg  [  TAG_W-1:0] tag_reg;
  reg                header_reg;
  reg                owned_slot_reg;
  wire               owned;
  wire               tag_wrap;

  assign owned = |cfg_pattern_source;

  always @(*) begin
    case (cfg_pattern_length)
      3'd0: length_mask = 4'b0000;
      3'd1: length_mask = 4'b0001;
      3'd2: length_mask = 4'b0011;
      3'd3: length_mask = 4'b0111;
      default: length_mask = 4'b1111;
    endcase
  end

  assign tag_wrap = (target_reg[CNUM_W-1:4] == {(CNUM_W - 4) {1'b0}}) &
      (target_reg[3:0] < cfg_pattern_tag_offset);

  always @(posedge clk) begin
    if (tok_valid[POS_ENTRY]) begin
      entry_reg <= target_reg[ENTRY_W-1:0] & length_mask;
      tag_reg    <= target_reg[TAG_W-1:0] - cfg_pattern_tag_offset[TAG_W-1:0] +
          (tag_wrap ? TAG_WRAP_STEP : {TAG_W{1'b0}});
      header_reg <= cfg_pattern_header;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_slot_reg <= 1'b0;
    end else if (tok_valid[POS_ENTRY]) begin
      owned_slot_reg <= owned;
    end
  end

  // Read schedule: the parity row at position 3, data rows 0 to 5 at positions 4 to 9
  wire          slot_read;
  reg     [2:0] slot_row;
  integer       row_step;

  assign slot_read = owned_slot_reg & (|tok_valid[POS_ROW_READ+DATA_ROWS-1:POS_PARITY_READ]);

  always @(*) begin
    slot_row = PARITY_ROW;
    for (row_step = 0; row_step < DATA_ROWS; row_step = row_step + 1) begin
      if (tok_valid[POS_ROW_READ+row_step]) begin
        slot_row = row_step[2:0];
      end
    end
  end

  // Window port sequence
  // A byte write reads its data row (step 0) and parity row (1), then writes the data row (2)
  // and the parity row (3).
  localparam RMW_STEPS = 3;
  reg  [RMW_STEPS-1:1] rmw_step_reg;
  reg  [  ENTRY_W-1:0] win_entry_reg;
  reg  [          3:0] win_word_reg;
  reg  [          1:0] win_byte_reg;
  reg  [   BYTE_W-1:0] win_data_reg;
  reg  [    ROW_W-1:0] merged_reg;
  reg  [    ROW_W-1:0] parity_row_reg;
  reg                  new_parity_reg;
  reg                  read_bypass_reg;
  reg  [   BYTE_W-1:0] rdata_hold_reg;
  reg                  read_half_reg;
  reg  [          1:0] read_byte_reg;
  wire [    ROW_W-1:0] rd_data;
  wire [          5:0] win_byte_at;
  wire [          5:0] read_byte_at;
  /* verilator lint_off UNUSEDSIGNAL */  // only the low byte is read
  wire [    ROW_W-1:0] read_row_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   WORD_W-1:0] merged_word;
  reg  [    ROW_W-1:0] parity_row_new;
  wire [  ENTRY_W-1:0] pattern_win_entry;
  wire [          3:0] pattern_win_word;
  wire [          1:0] pattern_win_byte;

  assign pattern_win_entry = pattern_win_addr[9:6];
  assign pattern_win_word  = pattern_win_addr[5:2];
  assign pattern_win_byte  = pattern_win_addr[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_step_reg <= {(RMW_STEPS - 1) {1'b0}};
    end else begin
      rmw_step_reg <= {rmw_step_reg[RMW_STEPS-2:1], pattern_win_write};
    end
  end

  always @(posedge clk) begin
    if (pattern_win_write) begin
      win_entry_reg <= pattern_win_entry;
      win_word_reg  <= pattern_win_word;
      win_byte_reg  <= pattern_win_byte;
      win_data_reg  <= pattern_win_wdata;
    end
  end

  assign win_byte_at = {win_word_reg[0], win_byte_reg, 3'b000};

  always @(posedge clk) begin
    if (rmw_step_reg[1]) begin
      merged_reg <= rd_data;
      merged_reg[win_byte_at+:BYTE_W] <= win_data_reg;
    end
  end

  assign merged_word = win_word_reg[0] ? merged_reg[ROW_W-1:WORD_W] : merged_reg[WORD_W-1:0];

  always @(posedge clk) begin
    if (rmw_step_reg[2]) begin
      parity_row_reg <= rd_data;
      new_parity_reg <= ^merged_word;
    end
  end

  always @(*) begin
    parity_row_new = parity_row_reg;
    parity_row_new[{2'b00, win_word_reg}] = new_parity_reg;
  end

  // Memory port
  reg              rmw_last_reg;
  reg              port_en;
  reg              port_we;
  reg [ADDR_W-1:0] port_addr;
  reg [ ROW_W-1:0] port_wr_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_last_reg <= 1'b0;
    end else begin
      rmw_last_reg <= rmw_step_reg[RMW_STEPS-1];
    end
  end

  always @(*) begin
    port_en      = 1'b0;
    port_we      = 1'b0;
    port_addr    = {entry_reg, slot_row};
    port_wr_data = merged_reg;
    if (pattern_win_write) begin
      port_en   = 1'b1;
      port_addr = {pattern_win_entry, pattern_win_word[3:1]};
    end else if (rmw_step_reg[1]) begin
      port_en   = 1'b1;
      port_addr = {win_entry_reg, PARITY_ROW};
    end else if (rmw_step_reg[2]) begin
      port_en   = 1'b1;
      port_we   = 1'b1;
      port_addr = {win_entry_reg, win_word_reg[3:1]};
    end else if (rmw_last_reg) begin
      port_en      = 1'b1;
      port_we      = 1'b1;
      port_addr    = {win_entry_reg, PARITY_ROW};
      port_wr_data = parity_row_new;
    end else if (pattern_win_read) begin
      port_en   = 1'b1;
      port_addr = {pattern_win_entry, pattern_win_word[3:1]};
    end else if (slot_read) begin
      port_en = 1'b1;
    end
  end

  mt_ram_1rw #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_memory (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_en     (port_en),
      .s_we     (port_we),
      .s_addr   (port_addr),
      .s_wr_data(port_wr_data),
      .m_rd_data(rd_data)
  );

  // Window read data, held until the next read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_bypass_reg <= 1'b0;
    end else begin
      read_bypass_reg <= pattern_win_read;
    end
  end

  always @(posedge clk) begin
    if (pattern_win_read) begin
      read_half_reg <= pattern_win_word[0];
      read_byte_reg <= pattern_win_byte;
    end
  end

  assign read_byte_at = {read_half_reg, read_byte_reg, 3'b000};
  assign read_row_shifted = rd_data >> read_byte_at;
  assign pattern_win_rdata = read_bypass_reg ? read_row_shifted[BYTE_W-1:0] : rdata_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_hold_reg <= {BYTE_W{1'b0}};
    end else begin
      rdata_hold_reg <= pattern_win_rdata;
    end
  end

  // Staged entries
  // B is loaded row by row as the rows arrive, A takes B at the capture. A slot that does not own
  // the memory clears B, so no undefined word reaches the aligner.
  reg     [ENTRY_BITS-1:0] staged_a_reg;
  reg     [ENTRY_BITS-1:0] staged_b_reg;
  reg     [     LINKS-1:0] parity_fail_a_reg;
  reg     [     LINKS-1:0] parity_fail_b_reg;
  reg     [     LINKS-1:0] parity_bits_reg;
  wire    [    WORD_W-1:0] row_low;
  wire    [    WORD_W-1:0] row_high;
  wire    [    WORD_W-1:0] row_low_out;
  wire    [    WORD_W-1:0] row_high_out;
  integer                  take_step;

  assign row_low = rd_data[WORD_W-1:0];
  assign row_high = rd_data[ROW_W-1:WORD_W];
  assign row_low_out = header_reg ? {1'b1, tag_reg, row_low[TAG_LO-1:0]} : row_low;
  assign row_high_out = header_reg ? {1'b1, tag_reg, row_high[TAG_LO-1:0]} : row_high;

  always @(posedge clk) begin
    if (owned_slot_reg && tok_valid[POS_PARITY_TAKE]) begin
      parity_bits_reg <= rd_data[LINKS-1:0];
    end
  end

  always @(posedge clk) begin
    if (tok_valid[POS_CAPTURE]) begin
      staged_a_reg <= staged_b_reg;
    end
  end

  always @(posedge clk) begin
    if (!owned_slot_reg) begin
      if (tok_valid[POS_PARITY_READ]) begin
        staged_b_reg <= {ENTRY_BITS{1'b0}};
      end
    end else begin
      for (take_step = 0; take_step < DATA_ROWS; take_step = take_step + 1) begin
        if (tok_valid[POS_ROW_TAKE+take_step]) begin
          staged_b_reg[2*take_step*WORD_W+:WORD_W]     <= row_low_out;
          staged_b_reg[(2*take_step+1)*WORD_W+:WORD_W] <= row_high_out;
        end
      end
    end
  end

  // Parity failures travel with the staged words
  always @(posedge clk) begin
    if (!rst_n) begin
      parity_fail_a_reg <= {LINKS{1'b0}};
      parity_fail_b_reg <= {LINKS{1'b0}};
    end else begin
      if (tok_valid[POS_CAPTURE]) begin
        parity_fail_a_reg <= parity_fail_b_reg;
      end
      if (!owned_slot_reg) begin
        if (tok_valid[POS_PARITY_READ]) begin
          parity_fail_b_reg <= {LINKS{1'b0}};
        end
      end else begin
        for (take_step = 0; take_step < DATA_ROWS; take_step = take_step + 1) begin
          if (tok_valid[POS_ROW_TAKE+take_step]) begin
            parity_fail_b_reg[2*take_step]   <= (^row_low) ^ parity_bits_reg[2*take_step];
            parity_fail_b_reg[2*take_step+1] <= (^row_high) ^ parity_bits_reg[2*take_step+1];
          end
        end
      end
    end
  end

  // Staged-for numbers and valid bits (voted)
  // Entry B also keeps the number of the crossing before its own, which is the capture's
  // number when B is the next entry on time.
  wire [CNUM_W-1:0] for_a;
  wire [CNUM_W-1:0] for_b;
  wire [CNUM_W-1:0] pred_b;
  wire              valid_a;
  wire              valid_b;
  wire              for_a_mismatch;
  wire              for_b_mismatch;
  wire              pred_b_mismatch;
  wire              valid_a_mismatch;
  wire              valid_b_mismatch;

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_for_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_CAPTURE]),
      .d       (for_b),
      .q       (for_a),
      .mismatch(for_a_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_for_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_ENTRY]),
      .d       (target_reg),
      .q       (for_b),
      .mismatch(for_b_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_pred_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_ENTRY]),
      .d       (target_pred_reg),
      .q       (pred_b),
      .mismatch(pred_b_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_valid_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_CAPTURE]),
      .d       (valid_b),
      .q       (valid_a),
      .mismatch(valid_a_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_valid_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_valid[POS_ENTRY]),
      .d       (owned),
      .q       (valid_b),
      .mismatch(valid_b_mismatch)
  );

  // Prediction check at the capture
  wire a_on_time;
  wire b_on_time;
  wire wrong_a;
  wire wrong_b;
  wire slipped;

  assign a_on_time = tok_crossing_reset ? (for_a == {CNUM_W{1'b0}}) : (for_a == cnum_next);
  assign b_on_time = tok_crossing_reset ? (pred_b == {CNUM_W{1'b0}}) : (pred_b == cnum_next);
  assign wrong_a = ~valid_a | ~a_on_time;
  assign wrong_b = ~valid_b | ~b_on_time;
  assign slipped = |cfg_pattern_slip;

  assign gen_fail_high = parity_fail_a_reg | {LINKS{wrong_a}};
  assign gen_fail_low = slipped ? (parity_fail_b_reg | {LINKS{wrong_b}}) : {LINKS{1'b0}};
  assign gen_parity_fail = parity_fail_a_reg | (slipped ? parity_fail_b_reg : {LINKS{1'b0}});
  assign gen_predict_fail = {LINKS{wrong_a | (slipped & wrong_b)}};

  // Generated words, cut at the slip in the cycle before the capture
  reg [ENTRY_BITS-1:0] gen_word_reg;

  genvar word;
  generate
    for (word = 0; word < LINKS; word = word + 1) begin : g_word
      wire [2*WORD_W-1:0] pair;
      /* verilator lint_off UNUSEDSIGNAL */  // the low half is shifted out
      wire [2*WORD_W-1:0] slipped_pair;
      /* verilator lint_on UNUSEDSIGNAL */

      assign pair = {staged_a_reg[word*WORD_W+:WORD_W], staged_b_reg[word*WORD_W+:WORD_W]};
      assign slipped_pair = pair << cfg_pattern_slip;

      always @(posedge clk) begin
        if (tok_valid[POS_WORD]) begin
          gen_word_reg[word*WORD_W+:WORD_W] <= slipped_pair[2*WORD_W-1:WORD_W];
        end
      end
    end
  endgenerate

  assign gen_word = gen_word_reg;

  // Generator error count event
  reg counted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      counted_reg <= 1'b0;
    end else if (tok_valid[POS_CAPTURE]) begin
      counted_reg <= s_link_strobe & (|(cfg_pattern_source & (gen_fail_high | gen_fail_low)));
    end
  end

  assign gen_error_event = tok_valid[POS_COUNT] & counted_reg;

  // Search restart of the links a copy switched (voted)
  // The copy comes in cycle 1 of T; the restart waits for the capture of T + 1 and acts at its
  // lock decision, as the input link reset does.
  wire [LINKS-1:0] restart_mask;
  wire             restart_armed;
  wire             restart_due;
  wire             restart_fire;
  wire             restart_mask_mismatch;
  wire             restart_armed_mismatch;
  wire             restart_due_mismatch;

  assign restart_fire = restart_due & tok_valid[POS_RESTART];

  mt_tmr_reg #(
      .WIDTH(LINKS)
  ) u_restart_mask (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (pattern_copy | restart_fire),
      .d       (pattern_copy ? pattern_restart : {LINKS{1'b0}}),
      .q       (restart_mask),
      .mismatch(restart_mask_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_restart_armed (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (pattern_copy | tok_valid[POS_CAPTURE]),
      .d       (pattern_copy & (|pattern_restart)),
      .q       (restart_armed),
      .mismatch(restart_armed_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_restart_due (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (pattern_copy | restart_fire | (restart_armed & tok_valid[POS_CAPTURE])),
      .d       (~pattern_copy & ~restart_fire),
      .q       (restart_due),
      .mismatch(restart_due_mismatch)
  );

  assign pattern_restart_link = restart_mask & {LINKS{restart_fire}};

  assign pattern_upset = for_a_mismatch | for_b_mismatch | pred_b_mismatch | valid_a_mismatch |
      valid_b_mismatch | restart_mask_mismatch | restart_armed_mismatch | restart_due_mismatch;

endmodule
