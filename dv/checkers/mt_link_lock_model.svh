// Model of one link's lock rules from doc/interface.rst, shared by the
// link_lock proof harness and its concurrent twin. The includer declares
// the parameters, the step inputs and source_word.

// Captured words and their valid bits
logic [WORD_W-1:0] word_now;
logic [WORD_W-1:0] word_before;
logic [WORD_W-1:0] word_before2;
logic [       2:0] valid;

always @(posedge clk) begin
  if (!rst_n) begin
    word_now <= '0;
    word_before <= '0;
    word_before2 <= '0;
    valid <= '0;
  end else if (capture_step) begin
    word_now <= strobe ? source_word : '0;
    word_before <= word_now;
    word_before2 <= word_before;
    valid <= {valid[1:0], strobe};
  end else if (decide_step && restart_stream) begin
    valid <= {2'b00, valid[0]};
  end
end

// Qualification of every offset
logic [2*WORD_W-1:0] pair_now;
logic [2*WORD_W-1:0] pair_before;
logic [ OFFSETS-1:0] clean;

assign pair_now = {word_before, word_now};
assign pair_before = {word_before2, word_before};

for (genvar offset = 0; offset < OFFSETS; offset++) begin : g_offset
  logic [WORD_W-1:0] aligned_now;
  logic [WORD_W-1:0] aligned_before;
  logic [ TAG_W-1:0] tag_now;
  logic [ TAG_W-1:0] tag_before;
  logic              window_valid;

  assign aligned_now = pair_now[offset+:WORD_W];
  assign aligned_before = pair_before[offset+:WORD_W];
  assign tag_now = aligned_now[TAG_LO+:TAG_W];
  assign tag_before = aligned_before[TAG_LO+:TAG_W];
  assign window_valid = offset == 0 ? valid[1:0] == 2'b11 : valid == 3'b111;
  assign clean[offset] = window_valid && aligned_now[MARKER_BIT] &&
      (tag_now == TAG_W'(tag_before + 1'b1) || (tag_now == 3'd0 && tag_before == 3'd3));
end

// Model of the lock state
localparam int QUIET_W = 2;
localparam logic [QUIET_W-1:0] QUIET_MAX = '1;

logic                     model_locked;
logic [     OFFSET_W-1:0] model_offset;
logic [       LOSS_W-1:0] model_loss;
logic [      QUIET_W-1:0] model_quiet;
logic [     OFFSET_W-1:0] model_quiet_by;
logic [        RUN_W-1:0] model_run      [OFFSETS];
logic [        RUN_W-1:0] run_next       [OFFSETS];
logic [OFFSETS*RUN_W-1:0] model_runs;
logic                     searching;
logic                     counted;

// An input link reset unlocks and restarts the runs before this crossing counts
assign searching = !model_locked || restart;
assign counted   = valid == 3'b111 && !restart_stream;

for (genvar offset = 0; offset < OFFSETS; offset++) begin : g_run
  logic [RUN_W-1:0] run_from;

  assign run_from = restart ? '0 : model_run[offset];
  assign run_next[offset] = !(counted && clean[offset]) ? '0 :
      run_from == RUN_MAX ? RUN_MAX : run_from + 1'b1;
  assign model_runs[offset*RUN_W+:RUN_W] = model_run[offset];
end

// Highest updated run, how many offsets hold it, and how many have 2 or more
logic [    RUN_W-1:0] best;
logic [ OFFSET_W-1:0] leader;
logic [LEADERS_W-1:0] leaders;
logic [LEADERS_W-1:0] high_runs;
logic                 tied;
logic                 calm;
logic                 quiet;
logic                 same_leader;
logic [  QUIET_W-1:0] quiet_from;
logic [  QUIET_W-1:0] quiet_next;
logic                 lock_now;

always @(*) begin
  best = '0;
  for (int offset = 0; offset < OFFSETS; offset++) begin
    if (run_next[offset] > best) best = run_next[offset];
  end
  leader = '0;
  leaders = '0;
  high_runs = '0;
  for (int offset = 0; offset < OFFSETS; offset++) begin
    if (run_next[offset] == best) begin
      leader  = OFFSET_W'(offset);
      leaders = leaders + 1'b1;
    end
    if (run_next[offset] >= RUN_W'(2)) high_runs = high_runs + 1'b1;
  end
end

assign tied = leaders != LEADERS_W'(1);
assign calm = !tied && high_runs <= LEADERS_W'(1);
assign quiet = searching && counted && calm;
assign quiet_from = restart ? '0 : model_quiet;
assign same_leader = quiet_from != '0 && leader == model_quiet_by;
assign quiet_next = !quiet ? '0 : !same_leader ? QUIET_W'(1) :
    quiet_from == QUIET_MAX ? QUIET_MAX : quiet_from + 1'b1;
assign lock_now = quiet && quiet_next == QUIET_MAX && best >= lock_n;

// Reasons to drop a held lock
logic [OFFSETS-1:0] rival_full;
logic               rivalled;
logic               header_lost;
logic               loss_full;
logic               drop;
logic [   LOSS_W:0] loss_step;

for (genvar offset = 0; offset < OFFSETS; offset++) begin : g_rival
  assign rival_full[offset] = OFFSET_W'(offset) != model_offset && run_next[offset] == RUN_MAX;
end

assign rivalled = |rival_full;
assign loss_step = {1'b0, model_loss} + 1'b1;
assign header_lost = !clean[model_offset];
assign loss_full = header_lost && loss_step >= {1'b0, loss_n};
assign drop = !searching && (rivalled || loss_full);

always @(posedge clk) begin
  if (!rst_n) begin
    model_locked <= 1'b0;
    model_offset <= '0;
    model_loss <= '0;
    model_quiet <= '0;
    model_quiet_by <= '0;
    for (int offset = 0; offset < OFFSETS; offset++) model_run[offset] <= '0;
  end else if (decide_step) begin
    for (int offset = 0; offset < OFFSETS; offset++) model_run[offset] <= run_next[offset];
    model_loss <= '0;
    model_quiet <= '0;
    model_quiet_by <= '0;
    if (searching && lock_now) begin
      model_locked <= 1'b1;
      model_offset <= leader;
    end else if (searching) begin
      model_locked <= 1'b0;
      model_quiet  <= quiet_next;
      if (quiet) model_quiet_by <= leader;
    end else if (drop) begin
      model_locked <= 1'b0;
      for (int offset = 0; offset < OFFSETS; offset++) model_run[offset] <= '0;
    end else if (header_lost) begin
      model_loss <= loss_step[LOSS_W-1:0];
    end
  end
end

// Run of the last quiet crossing's leader, and whether it is 1
logic [RUN_W-1:0] leader_run;
logic             leader_first;

assign leader_run   = model_run[model_quiet_by];
assign leader_first = model_quiet != '0 && leader_run == RUN_W'(1);

// Calm decisions and leaders of the last three crossings, newest in bit 0
logic [2:0]               calm_history;
logic [2:0][OFFSET_W-1:0] leader_history;

always @(posedge clk) begin
  if (!rst_n) begin
    calm_history   <= '0;
    leader_history <= '0;
  end else if (decide_step) begin
    calm_history   <= {calm_history[1:0], calm};
    leader_history <= {leader_history[1:0], leader};
  end
end

// Decision inputs kept for the check in the cycle after
logic                decided;
logic                searched;
logic                held;
logic                was_counted;
logic                was_tied;
logic                was_lock_now;
logic [OFFSET_W-1:0] was_leader;
logic                was_rivalled;
logic                was_loss_full;
logic                stream_restarted;
logic                cur_valid_before;
logic                selected;
logic                expect_deliver;
logic                expect_enable;
logic [  LOSS_W-1:0] loss_n_used;

always @(posedge clk) begin
  decided          <= decide_step;
  searched         <= searching;
  held             <= !searching;
  was_counted      <= counted;
  was_tied         <= tied;
  was_lock_now     <= lock_now;
  was_leader       <= leader;
  was_rivalled     <= rivalled;
  was_loss_full    <= loss_full;
  stream_restarted <= restart_stream;
  cur_valid_before <= valid[0];
  selected         <= select_step;
  expect_deliver   <= enable && model_locked && clean[model_offset];
  expect_enable    <= enable;
  loss_n_used      <= loss_n;
end
