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
logic                     model_locked;
logic [     OFFSET_W-1:0] model_offset;
logic [       LOSS_W-1:0] model_loss;
logic [        RUN_W-1:0] model_run    [OFFSETS];
logic [        RUN_W-1:0] run_next     [OFFSETS];
logic [OFFSETS*RUN_W-1:0] model_runs;
logic                     searching;
logic                     counted;

assign searching = !model_locked || restart;
assign counted   = valid == 3'b111 && !restart_stream;

for (genvar offset = 0; offset < OFFSETS; offset++) begin : g_run
  logic [RUN_W-1:0] run_from;

  assign run_from = restart ? '0 : model_run[offset];
  assign run_next[offset] = !(counted && clean[offset]) ? '0 :
      run_from == RUN_MAX ? RUN_MAX : run_from + 1'b1;
  assign model_runs[offset*RUN_W+:RUN_W] = model_run[offset];
end

// Highest updated run and how many offsets hold it
logic [    RUN_W-1:0] best;
logic [ OFFSET_W-1:0] leader;
logic [LEADERS_W-1:0] leaders;
logic                 tied;
logic                 lead;

always @(*) begin
  best = '0;
  for (int offset = 0; offset < OFFSETS; offset++) begin
    if (run_next[offset] > best) best = run_next[offset];
  end
  leader  = '0;
  leaders = '0;
  for (int offset = 0; offset < OFFSETS; offset++) begin
    if (run_next[offset] == best) begin
      leader  = OFFSET_W'(offset);
      leaders = leaders + 1'b1;
    end
  end
end

assign tied = leaders != LEADERS_W'(1);
assign lead = !tied && best >= lock_n;

logic [LOSS_W:0] loss_step;

assign loss_step = {1'b0, model_loss} + 1'b1;

always @(posedge clk) begin
  if (!rst_n) begin
    model_locked <= 1'b0;
    model_offset <= '0;
    model_loss   <= '0;
    for (int offset = 0; offset < OFFSETS; offset++) model_run[offset] <= '0;
  end else if (decide_step) begin
    model_loss <= '0;
    for (int offset = 0; offset < OFFSETS; offset++) model_run[offset] <= '0;
    if (searching && lead) begin
      model_locked <= 1'b1;
      model_offset <= leader;
    end else if (searching) begin
      model_locked <= 1'b0;
      for (int offset = 0; offset < OFFSETS; offset++) model_run[offset] <= run_next[offset];
    end else if (!clean[model_offset] && loss_step >= {1'b0, loss_n}) begin
      model_locked <= 1'b0;
    end else if (!clean[model_offset]) begin
      model_loss <= loss_step[LOSS_W-1:0];
    end
  end
end

// Decision inputs kept for the check in the cycle after
logic                decided;
logic                searched;
logic                was_counted;
logic                was_tied;
logic                was_lead;
logic [OFFSET_W-1:0] was_leader;
logic                stream_restarted;
logic                cur_valid_before;
logic                selected;
logic                expect_deliver;
logic                expect_enable;
logic [  LOSS_W-1:0] loss_n_used;

always @(posedge clk) begin
  decided          <= decide_step;
  searched         <= searching;
  was_counted      <= counted;
  was_tied         <= tied;
  was_lead         <= lead;
  was_leader       <= leader;
  stream_restarted <= restart_stream;
  cur_valid_before <= valid[0];
  selected         <= select_step;
  expect_deliver   <= enable && model_locked && clean[model_offset];
  expect_enable    <= enable;
  loss_n_used      <= loss_n;
end
