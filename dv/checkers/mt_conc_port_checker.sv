// Port-level assertions of mt_conc
`include "mt_antecedent.svh"

`timescale 1ns / 1ps
module mt_conc_port_checker #(
    parameter int MAX_LINKS = 13
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_link_strobe,
    input logic                    watch_en,
    input logic                    i2c_sda_oe,
    input logic [MAX_LINKS*32-1:0] m_link_data,
    input logic                    m_link_strobe
);

  // The core leaves reset after two rising edges that sample rst_n high.
  logic [1:0] high_edges = 2'd0;
  logic       reset_seen = 1'b0;
  logic       seen_frame = 1'b0;
  logic       in_reset;

  assign in_reset = !rst_n || high_edges != 2'd2 || !reset_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges <= 2'd0;
    else if (high_edges != 2'd2) high_edges <= high_edges + 2'd1;
  end

  // Before rst_n first falls the block holds a random start state, so every
  // check waits for it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (in_reset) seen_frame <= 1'b0;
    else if (m_link_strobe === 1'b1) seen_frame <= 1'b1;
  end

  // Output frame strobe
  `MT_ANTECEDENT(mt_conc_port_checker, strobe_single_and_apart, clk, in_reset, m_link_strobe)
  strobe_single_and_apart :
  assert property (@(posedge clk) disable iff (in_reset) m_link_strobe |=> !m_link_strobe [* 12])
  else $error("m_link_strobe high again within 13 cycles");

  `MT_ANTECEDENT(mt_conc_port_checker, data_moves_with_strobe, clk, in_reset, !m_link_strobe)
  data_moves_with_strobe :
  assert property (@(posedge clk) disable iff (in_reset) !m_link_strobe |-> $stable(m_link_data))
  else $error("m_link_data changed without m_link_strobe");

  `MT_ANTECEDENT(mt_conc_port_checker, data_zero_before_first_frame, clk, in_reset,
                 !seen_frame && !m_link_strobe)
  data_zero_before_first_frame :
  assert property (@(posedge clk) disable iff (in_reset) !seen_frame && !m_link_strobe |-> m_link_data == '0)
  else $error("m_link_data not zero before the first frame after reset");

  // Unknown values
  control_outputs_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown({m_link_strobe, i2c_sda_oe}))
  else $error("m_link_strobe or i2c_sda_oe unknown");

  `MT_ANTECEDENT(mt_conc_port_checker, data_known_after_first_frame, clk, in_reset, seen_frame)
  data_known_after_first_frame :
  assert property (@(posedge clk) disable iff (in_reset) seen_frame |-> !$isunknown(m_link_data))
  else $error("m_link_data unknown after the first frame");

  // I2C target silent in reset. i2c_sda_oe drops as soon as rst_n falls, so
  // it is low at every edge that samples the core in reset.
  `MT_ANTECEDENT(mt_conc_port_checker, sda_released_in_reset, clk, 1'b0, reset_seen && in_reset)
  sda_released_in_reset :
  assert property (@(posedge clk) reset_seen && in_reset |-> i2c_sda_oe == 1'b0)
  else $error("i2c_sda_oe high while the core is in reset");

  // Every strobe of running traffic is followed by a frame
  `MT_ANTECEDENT(mt_conc_port_checker, frame_follows_strobe, clk, in_reset,
                 s_link_strobe && watch_en)
  frame_follows_strobe :
  assert property (@(posedge clk) disable iff (in_reset) s_link_strobe && watch_en |-> ##[1:64] m_link_strobe)
  else $error("no frame within 64 cycles of a strobe");

endmodule
