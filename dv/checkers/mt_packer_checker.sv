// Invariants of the packer and framer
`include "mt_defs.vh"

module mt_packer_checker #(
    parameter int MAX_LINKS = 13
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                 `MT_L:0] tok_valid,
    input logic                            pack_train,
    input logic [                     3:0] cfg_out_links,
    input logic [                     7:0] cfg_train_count,
    input logic [          `MT_LINK_W-1:0] cfg_idle_word,
    input logic [MAX_LINKS*`MT_LINK_W-1:0] m_link_data,
    input logic                            m_link_strobe,
    input logic [                     7:0] train_left
);

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LINK_W = `MT_LINK_W;
  localparam int PACK_POS = `MT_TP_PACK;

  // Count of the run in progress, taken when the run starts
  logic [7:0] run_count_reg;
  logic       framed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_count_reg <= '0;
    end else if (tok_valid[PACK_POS] && pack_train) begin
      run_count_reg <= cfg_train_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_reg <= 1'b0;
    end else if (m_link_strobe) begin
      framed_reg <= 1'b1;
    end
  end

  function automatic bit idle_above(input logic [MAX_LINKS*LINK_W-1:0] data,
                                    input logic [3:0] out_links, input logic [LINK_W-1:0] idle);
    idle_above = 1'b1;
    for (int link = 0; link < MAX_LINKS; link++) begin
      if (link >= int'(out_links) && data[link*LINK_W+:LINK_W] != idle) begin
        idle_above = 1'b0;
      end
    end
  endfunction

  // Tokens one slot apart at the output position
  property p_token_spacing;
    @(posedge clk) disable iff (!rst_n) tok_valid[L] |-> !(|tok_valid[L-1:L-SLOT+1]);
  endproperty
  a_token_spacing :
  assert property (p_token_spacing)
  else $error("two tokens closer than a slot in the packer positions");

  // Strobe exactly at position 64
  property p_strobe_position;
    @(posedge clk) disable iff (!rst_n) m_link_strobe == tok_valid[L];
  endproperty
  a_strobe_position :
  assert property (p_strobe_position)
  else $error("m_link_strobe %0b with token at 64 %0b", m_link_strobe, tok_valid[L]);

  // Frame changes only with the strobe
  property p_data_hold;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        m_link_data
    ) |-> m_link_strobe;
  endproperty
  a_data_hold :
  assert property (p_data_hold)
  else $error("m_link_data changed without m_link_strobe");

  // Zero before the first frame
  property p_zero_before_frame;
    @(posedge clk) disable iff (!rst_n) !framed_reg && !m_link_strobe |-> m_link_data == '0;
  endproperty
  a_zero_before_frame :
  assert property (p_zero_before_frame)
  else $error("m_link_data not zero before the first frame after reset");

  // Links from OUT_LINKS up carry the idle word
  property p_idle_links;
    @(posedge clk) disable iff (!rst_n) m_link_strobe |-> idle_above(
        m_link_data, cfg_out_links, cfg_idle_word
    );
  endproperty
  a_idle_links :
  assert property (p_idle_links)
  else $error("a link from OUT_LINKS %0d up does not carry the idle word", cfg_out_links);

  // Training counter loads only at position 58
  property p_train_load;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        train_left
    ) |-> $past(
        tok_valid[PACK_POS]
    );
  endproperty
  a_train_load :
  assert property (p_train_load)
  else $error("training counter changed away from position 58");

  // The run never owes more frames than TRAIN_COUNT of the crossing that started it, so it is
  // below cfg_train_count whenever no commit has changed that since.
  property p_train_bound;
    @(posedge clk) disable iff (!rst_n) train_left != '0 |-> train_left < run_count_reg;
  endproperty
  a_train_bound :
  assert property (p_train_bound)
  else $error("training counter %0d not below the run's count %0d", train_left, run_count_reg);

endmodule

bind mt_packer mt_packer_checker #(
    .MAX_LINKS(MAX_LINKS)
) u_packer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tok_valid      (tok_valid),
    .pack_train     (pack_train),
    .cfg_out_links  (cfg_out_links),
    .cfg_train_count(cfg_train_count),
    .cfg_idle_word  (cfg_idle_word),
    .m_link_data    (m_link_data),
    .m_link_strobe  (m_link_strobe),
    .train_left     (train_left)
);
