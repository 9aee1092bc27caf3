// Synthesized netlist of mt_conc under the name and parameters the testbench expects
`timescale 1ns / 1ps
`include "mt_defs.vh"

module mt_conc #(
    parameter int MAX_LINKS = 13,
    parameter int ACC_W     = 16,
    parameter int BUF_DEPTH = 12
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [`MT_IN_LINKS*32-1:0] s_link_data,
    input  logic                       s_link_strobe,
    input  logic [     `MT_FCMD_W-1:0] s_fast_cmd,
    input  logic                       i2c_scl,
    input  logic                       i2c_sda_in,
    output logic                       i2c_sda_oe,
    input  logic [                2:0] i2c_addr,
    output logic [   MAX_LINKS*32-1:0] m_link_data,
    output logic                       m_link_strobe
);

  // Synthesis builds the block at its default parameters only
  localparam int NETLIST_MAX_LINKS = 13;
  localparam int NETLIST_ACC_W = 16;
  localparam int NETLIST_BUF_DEPTH = 12;

  localparam bit NETLIST_FITS = MAX_LINKS == NETLIST_MAX_LINKS && ACC_W == NETLIST_ACC_W &&
      BUF_DEPTH == NETLIST_BUF_DEPTH;

  if (!NETLIST_FITS) begin : g_wrong_build
    $error(
        "netlist is built at MAX_LINKS %0d, ACC_W %0d, BUF_DEPTH %0d, not %0d, %0d, %0d",
        NETLIST_MAX_LINKS,
        NETLIST_ACC_W,
        NETLIST_BUF_DEPTH,
        MAX_LINKS,
        ACC_W,
        BUF_DEPTH
    );
  end

  mt_conc_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_link_data  (s_link_data),
      .s_link_strobe(s_link_strobe),
      .s_fast_cmd   (s_fast_cmd),
      .i2c_scl      (i2c_scl),
      .i2c_sda_in   (i2c_sda_in),
      .i2c_sda_oe   (i2c_sda_oe),
      .i2c_addr     (i2c_addr),
      .m_link_data  (m_link_data),
      .m_link_strobe(m_link_strobe)
  );

endmodule
