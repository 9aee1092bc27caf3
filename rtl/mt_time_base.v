`include "mt_defs.vh"

// Slot phase counter, token line and crossing bookkeeping. The phase counter
// locks to the first strobe and starts a token at every later phase 0. Each token
// shifts down a voted delay line that carries its commit, error and fast-command
// bits past the units. We relock only after four slots whose one strobe came at
// the same other phase, and flag every token in flight when we do.
module mt_time_base (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              s_link_strobe,
    input  wire [            `MT_FCMD_W-1:0] s_fast_cmd,
    input  wire [                       3:0] cfg_tag_offset,
    input  wire [          `MT_IN_LINKS-1:0] link_deliver,
    input  wire [`MT_IN_LINKS*`MT_TAG_W-1:0] link_tag,
    input  wire [          `MT_IN_LINKS-1:0] link_error,
    input  wire                              commit_fire,
    output wire [                   `MT_L:0] tok_valid,
    output wire [                   `MT_L:0] tok_commit,
    output wire                              tok_crossing_reset,
    output wire [            `MT_CNUM_W-1:0] cnum_next,
    output wire                              align_restart,
    output wire                              pack_strobe_err,
    output wire                              pack_link_err,
    output wire                              pack_train,
    output wire [            `MT_CNUM_W-1:0] crossing_number,
    output wire [                       3:0] phase,
    output wire                              phase_locked,
    output wire [           `MT_ORBIT_W-1:0] orbit_count,
    output wire                              ev_strobe_err,
    output wire                              ev_fcmd_invalid,
    output wire                              ev_off_wrap,
    output wire                              ev_tag_mismatch,
    output wire                              upset
);

  localparam L = `MT_L;
  localparam PHASE_W = 4;
  localparam [PHASE_W-1:0] LAST_PHASE = `MT_SLOT_CYCLES - 1;
  localparam [PHASE_W-1:0] EARLY_PHASE = 7;
  localparam RUN_W = 2;
  localparam [RUN_W-1:0] RUN_RELOCK = 3;
  localparam OTHERS_W = 2;
  localparam [OTHERS_W-1:0] OTHERS_MANY = 2;
  localparam CNUM_W = `MT_CNUM_W;
  localparam [CNUM_W-1:0] CNUM_LAST = `MT_CROSSINGS - 1;
  localparam ORBIT_W = `MT_ORBIT_W;
  localparam TAG_W = `MT_TAG_W;
  localparam OFFSET_W = 4;
  localparam integer CROSSINGS = `MT_CROSSINGS;
  localparam [TAG_W-1:0] TAG_WRAP_STEP = CROSSINGS[TAG_W-1:0];
  localparam LINKS = `MT_IN_LINKS;

  // token positions
  localparam POS_RESTART = 2;
  localparam POS_TAG = `MT_TP_CELLS;
  localparam POS_LINK_ERR = `MT_TP_LINK_ERR;
  localparam POS_STROBE_ERR = `MT_TP_STROBE_ERR;
  localparam POS_PACK = `MT_TP_PACK;
  localparam CHAIN_STEP = `MT_SLOT_CYCLES;
  localparam CHAIN_STAGES = 6;

  // voted state
  wire [            PHASE_W-1:0] phase_reg;
  wire                           locked_reg;
  wire                           seen_zero_reg;
  wire [           OTHERS_W-1:0] others_reg;
  wire [            PHASE_W-1:0] lone_phase_reg;
  wire [            PHASE_W-1:0] candidate_reg;
  wire [              RUN_W-1:0] run_reg;
  wire                           slot_err_reg;
  wire [             CNUM_W-1:0] cnum_next_reg;
  wire                           wrap_reg;
  wire                           first_reg;
  wire [            ORBIT_W-1:0] orbit_reg;
  wire [                    L:1] valid_reg;
  wire [                    L:1] commit_reg;
  wire [             POS_PACK:2] strobe_err_reg;
  wire [  POS_PACK:POS_LINK_ERR] link_err_reg;
  wire [          POS_RESTART:1] restart_reg;
  wire [             POS_PACK:1] train_reg;
  wire [CHAIN_STAGES*CNUM_W-1:0] chain_reg;

  wire [            PHASE_W-1:0] phase_next;
  wire                           locked_next;
  reg                            seen_zero_next;
  reg  [           OTHERS_W-1:0] others_next;
  reg  [            PHASE_W-1:0] lone_phase_next;
  reg  [            PHASE_W-1:0] candidate_next;
  reg  [              RUN_W-1:0] run_next;
  wire                           slot_err_next;
  wire [             CNUM_W-1:0] cnum_next_next;
  wire                           wrap_next;
  wire [            ORBIT_W-1:0] orbit_next;
  wire [                    L:1] valid_next;
  wire [                    L:1] commit_next;
  reg  [             POS_PACK:2] strobe_err_next;
  wire [  POS_PACK:POS_LINK_ERR] link_err_next;
  wire [          POS_RESTART:1] restart_next;
  wire [             POS_PACK:1] train_next;
  wire [CHAIN_STAGES*CNUM_W-1:0] chain_next;
  wire [       CHAIN_STAGES-1:0] chain_load;
  wire [       CHAIN_STAGES-1:0] chain_mismatch;

  // slot phase and strobe check
  wire                           phase_zero;
  wire                           phase_last;
  wire                           tok_start;
  wire                           lock_now;
  wire                           strobe_off;
  wire                           strobe_missing;
  wire                           strobe_err;
  wire                           relock;
  wire                           relock_early;

  assign phase_zero = phase_reg == {PHASE_W{1'b0}};
  assign phase_last = phase_reg == LAST_PHASE;
  assign tok_start = locked_reg & phase_zero;
  assign lock_now = ~locked_reg & s_link_strobe;
  assign strobe_off = locked_reg & ~phase_zero & s_link_strobe;
  assign strobe_missing = tok_start & ~s_link_strobe;
  assign strobe_err = strobe_off | strobe_missing;

  assign relock = strobe_off & ~seen_zero_reg & (others_reg == {OTHERS_W{1'b0}}) &
      (run_reg == RUN_RELOCK) & (candidate_reg == phase_reg);
  assign relock_early = relock & (phase_reg >= EARLY_PHASE);

  assign phase_next = (lock_now | relock) ? {{(PHASE_W - 1) {1'b0}}, 1'b1} :
      phase_last ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
  assign locked_next = locked_reg | s_link_strobe;

  // relock tracking
  wire [OTHERS_W-1:0] others_now;
  wire [ PHASE_W-1:0] lone_phase_now;
  wire                slot_lone;

  assign others_now = (strobe_off && others_reg != OTHERS_MANY) ? others_reg + 1'b1 : others_reg;
  assign lone_phase_now = (others_reg == {OTHERS_W{1'b0}}) ? phase_reg : lone_phase_reg;
  assign slot_lone = ~seen_zero_reg & (others_now == {{(OTHERS_W - 1) {1'b0}}, 1'b1});

  always @(*) begin
    seen_zero_next = seen_zero_reg;
    others_next = others_now;
    lone_phase_next = (strobe_off && others_reg == {OTHERS_W{1'b0}}) ? phase_reg : lone_phase_reg;
    candidate_next = candidate_reg;
    run_next = run_reg;
    if (!locked_reg || relock) begin
      seen_zero_next = 1'b1;
      others_next = {OTHERS_W{1'b0}};
      run_next = {RUN_W{1'b0}};
    end else if (phase_last) begin
      seen_zero_next = 1'b0;
      others_next = {OTHERS_W{1'b0}};
      if (!slot_lone) begin
        run_next = {RUN_W{1'b0}};
      end else begin
        candidate_next = lone_phase_now;
        if (lone_phase_now == candidate_reg && run_reg != {RUN_W{1'b0}}) begin
          run_next = (run_reg == RUN_RELOCK) ? RUN_RELOCK : run_reg + 1'b1;
        end else begin
          run_next = {{(RUN_W - 1) {1'b0}}, 1'b1};
        end
      end
    end else if (phase_zero) begin
      seen_zero_next = s_link_strobe;
    end
  end

  // errors of this slot, inserted into its token at position 13
  assign slot_err_next = locked_reg & ~phase_last & ~relock & (slot_err_reg | strobe_err);

  // fast commands
  wire fcmd_take;
  wire fcmd_known;
  wire fcmd_crossing;
  wire fcmd_orbit;
  wire fcmd_in_reset;
  wire fcmd_out_reset;

  assign fcmd_take = tok_start & s_link_strobe;
  assign fcmd_known = (s_fast_cmd == `MT_FCMD_IDLE) |
      (s_fast_cmd == `MT_FCMD_CROSSING_RESET) |
      (s_fast_cmd == `MT_FCMD_ORBIT_RESET) |
      (s_fast_cmd == `MT_FCMD_IN_LINK_RESET) |
      (s_fast_cmd == `MT_FCMD_OUT_LINK_RESET);
  assign fcmd_crossing = fcmd_take & (s_fast_cmd == `MT_FCMD_CROSSING_RESET);
  assign fcmd_orbit = fcmd_take & (s_fast_cmd == `MT_FCMD_ORBIT_RESET);
  assign fcmd_in_reset = fcmd_take & (s_fast_cmd == `MT_FCMD_IN_LINK_RESET);
  assign fcmd_out_reset = fcmd_take & (s_fast_cmd == `MT_FCMD_OUT_LINK_RESET);

  // crossing and orbit counters
  wire [CNUM_W-1:0] cnum_step;
  wire [CNUM_W-1:0] cnum_token;
  wire              cnum_zero;

  assign cnum_step = (cnum_next_reg == CNUM_LAST) ? {CNUM_W{1'b0}} : cnum_next_reg + 1'b1;
  assign cnum_token = fcmd_crossing ? {CNUM_W{1'b0}} : cnum_next_reg;
  assign cnum_zero = fcmd_crossing | (cnum_next_reg == {CNUM_W{1'b0}});

  // The relock slot starts no token, so an early relock and a token start never
  // meet in one cycle.
  assign cnum_next_next = (tok_start & fcmd_crossing) ? {{(CNUM_W - 1) {1'b0}}, 1'b1} : cnum_step;
  assign wrap_next = ~fcmd_crossing & (cnum_next_reg == CNUM_LAST);
  assign orbit_next = fcmd_orbit ? {ORBIT_W{1'b0}} :
      (cnum_zero & ~first_reg) ? orbit_reg + 1'b1 : orbit_reg;

  // crossing number chain, one stage per slot of travel
  genvar stage;
  generate
    for (stage = 0; stage < CHAIN_STAGES; stage = stage + 1) begin : g_chain
      localparam LOAD_POS = (stage == CHAIN_STAGES - 1) ? POS_PACK - 1 : stage * CHAIN_STEP;

      assign chain_load[stage] = tok_valid[LOAD_POS];

      if (stage == 0) begin : g_head
        assign chain_next[CNUM_W-1:0] = cnum_token;
      end else begin : g_tail
        assign chain_next[stage*CNUM_W+:CNUM_W] = chain_reg[(stage-1)*CNUM_W+:CNUM_W];
      end

      mt_tmr_reg #(
          .WIDTH(CNUM_W)
      ) u_chain (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (chain_load[stage]),
          .d       (chain_next[stage*CNUM_W+:CNUM_W]),
          .q       (chain_reg[stage*CNUM_W+:CNUM_W]),
          .mismatch(chain_mismatch[stage])
      );
    end
  endgenerate

  // tag check at position 4
  wire    [CNUM_W-1:0] cnum_head;
  wire                 tag_wrap;
  wire    [ TAG_W-1:0] tag_expect;
  reg     [ LINKS-1:0] tag_differs;
  wire                 tag_mismatch;
  wire                 link_bad;
  integer              link;

  assign cnum_head = chain_reg[CNUM_W-1:0];
  assign tag_wrap = (cnum_head[CNUM_W-1:OFFSET_W] == {(CNUM_W - OFFSET_W) {1'b0}}) &
      (cnum_head[OFFSET_W-1:0] < cfg_tag_offset);
  assign tag_expect = cnum_head[TAG_W-1:0] - cfg_tag_offset[TAG_W-1:0] +
      (tag_wrap ? TAG_WRAP_STEP : {TAG_W{1'b0}});

  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      tag_differs[link] = link_deliver[link] & (link_tag[link*TAG_W+:TAG_W] != tag_expect);
    end
  end

  assign tag_mismatch = valid_reg[POS_TAG] & (|tag_differs);
  assign link_bad = valid_reg[POS_TAG] & (|link_error);

  // token line
  integer pos;

  assign valid_next = {valid_reg[L-1:1], tok_start};
  assign commit_next = {commit_reg[L-1:1], tok_start & commit_fire};
  assign link_err_next = {link_err_reg[POS_PACK-1:POS_LINK_ERR], tag_mismatch | link_bad};
  assign restart_next = {restart_reg[POS_RESTART-1:1], fcmd_in_reset};
  assign train_next = {train_reg[POS_PACK-1:1], fcmd_out_reset};

  // A relock flags every token up to position 57, whose flags still reach the
  // packer. Tokens at 58 and beyond have already been read. After a relock the
  // token passing position 12 was in flight and is flagged anyway, so the errors
  // of the relock slot that it picks up change nothing.
  always @(*) begin
    strobe_err_next[2] = relock & valid_reg[1];
    for (pos = 3; pos <= POS_PACK; pos = pos + 1) begin
      if (pos == POS_STROBE_ERR) begin
        strobe_err_next[pos] = strobe_err_reg[pos-1] |
            (valid_reg[pos-1] & (relock | slot_err_reg | strobe_err));
      end else begin
        strobe_err_next[pos] = strobe_err_reg[pos-1] | (relock & valid_reg[pos-1]);
      end
    end
  end

  // triplicated state
  wire phase_mismatch;
  wire locked_mismatch;
  wire relock_mismatch;
  wire slot_err_mismatch;
  wire cnum_next_mismatch;
  wire wrap_mismatch;
  wire first_mismatch;
  wire orbit_mismatch;
  wire valid_mismatch;
  wire commit_mismatch;
  wire strobe_err_mismatch;
  wire link_err_mismatch;
  wire restart_mismatch;
  wire train_mismatch;

  mt_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_phase (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (phase_next),
      .q       (phase_reg),
      .mismatch(phase_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_locked (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (locked_next),
      .q       (locked_reg),
      .mismatch(locked_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1 + OTHERS_W + 2 * PHASE_W + RUN_W)
  ) u_relock (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       ({seen_zero_next, others_next, lone_phase_next, candidate_next, run_next}),
      .q       ({seen_zero_reg, others_reg, lone_phase_reg, candidate_reg, run_reg}),
      .mismatch(relock_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1)
  ) u_slot_err (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (slot_err_next),
      .q       (slot_err_reg),
      .mismatch(slot_err_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(CNUM_W)
  ) u_cnum_next (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_start | relock_early),
      .d       (cnum_next_next),
      .q       (cnum_next_reg),
      .mismatch(cnum_next_mismatch)
  );

  // Reset as if the last crossing were 3563, so the first token is not off the wrap.
  mt_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_wrap (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_start),
      .d       (wrap_next),
      .q       (wrap_reg),
      .mismatch(wrap_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_first (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_start),
      .d       (1'b0),
      .q       (first_reg),
      .mismatch(first_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(ORBIT_W)
  ) u_orbit (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tok_start),
      .d       (orbit_next),
      .q       (orbit_reg),
      .mismatch(orbit_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(L)
  ) u_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (valid_next),
      .q       (valid_reg),
      .mismatch(valid_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(L)
  ) u_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (commit_next),
      .q       (commit_reg),
      .mismatch(commit_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(POS_PACK - 1)
  ) u_strobe_err (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (strobe_err_next),
      .q       (strobe_err_reg),
      .mismatch(strobe_err_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(POS_PACK - POS_LINK_ERR + 1)
  ) u_link_err (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (link_err_next),
      .q       (link_err_reg),
      .mismatch(link_err_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(POS_RESTART)
  ) u_restart (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (restart_next),
      .q       (restart_reg),
      .mismatch(restart_mismatch)
  );

  mt_tmr_reg #(
      .WIDTH(POS_PACK)
  ) u_train (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (train_next),
      .q       (train_reg),
      .mismatch(train_mismatch)
  );

  // outputs
  assign tok_valid = {valid_reg, tok_start};
  assign tok_commit = {commit_reg, tok_start & commit_fire};
  assign tok_crossing_reset = fcmd_crossing;
  assign cnum_next = cnum_next_reg;
  assign align_restart = restart_reg[POS_RESTART];
  assign pack_strobe_err = strobe_err_reg[POS_PACK];
  assign pack_link_err = link_err_reg[POS_PACK];
  assign pack_train = train_reg[POS_PACK];
  assign crossing_number = chain_reg[(CHAIN_STAGES-1)*CNUM_W+:CNUM_W];
  assign phase = phase_reg;
  assign phase_locked = locked_reg;
  assign orbit_count = orbit_reg;
  assign ev_strobe_err = strobe_err;
  assign ev_fcmd_invalid = fcmd_take & ~fcmd_known;
  assign ev_off_wrap = fcmd_crossing & ~wrap_reg;
  assign ev_tag_mismatch = tag_mismatch;

  assign upset = phase_mismatch | locked_mismatch | relock_mismatch | slot_err_mismatch |
      cnum_next_mismatch | wrap_mismatch | first_mismatch | orbit_mismatch | (|chain_mismatch) |
      valid_mismatch | commit_mismatch | strobe_err_mismatch | link_err_mismatch |
      restart_mismatch | train_mismatch;

endmodule
