// The whole block from its pins with free strobes and resets; the bound port checker holds the assertion
`include "mt_defs.vh"

module strobe_ports_harness (
    input logic                               clk,
    input logic                               rst_n,
    input logic [`MT_IN_LINKS*`MT_LINK_W-1:0] s_link_data,
    input logic                               s_link_strobe,
    input logic [             `MT_FCMD_W-1:0] s_fast_cmd,
    input logic                               i2c_scl,
    input logic                               i2c_sda_in,
    input logic [                        2:0] i2c_addr
);

  localparam int MAX_LINKS = 4;

  logic [MAX_LINKS*`MT_LINK_W-1:0] m_link_data;
  logic                            m_link_strobe;
  logic                            i2c_sda_oe;

  mt_conc #(
      .MAX_LINKS(MAX_LINKS),
      .ACC_W    (14),
      .BUF_DEPTH(4)
  ) u_conc (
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

  // First cycle in reset; after it rst_n and the strobe are free
  logic started;

  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Helper invariants
  //
  // The pin model and the time base agree state by state, so that the proof can close on
  // them. The time base closes a slot at phase 12 and the model at the next phase 0, so the
  // slot's strobe counts are compared at phases 1 to 12 only.
  logic in_reset;
  logic locked;
  logic [3:0] phase;

  assign in_reset = u_conc.u_mt_formal_strobe_port_checker.in_reset;
  assign locked = u_conc.u_mt_formal_strobe_port_checker.locked;
  assign phase = u_conc.u_mt_formal_strobe_port_checker.phase;

  always @(posedge clk) begin
    if (started) begin
      assert (in_reset == !u_conc.core_rst_n);
      assert (u_conc.u_mt_formal_strobe_port_checker.accepted_history == u_conc.u_time_base.valid_reg);
      assert (locked == u_conc.u_time_base.locked_reg);
      if (!in_reset) begin
        assert (u_conc.u_mt_formal_strobe_port_checker.accepted == u_conc.tok_valid[0]);
      end
      if (locked) begin
        assert (phase == u_conc.u_time_base.phase_reg);
      end
      if (locked && phase != '0) begin
        assert (u_conc.u_mt_formal_strobe_port_checker.zero_seen == u_conc.u_time_base.seen_zero_reg);
        assert (u_conc.u_mt_formal_strobe_port_checker.strays == u_conc.u_time_base.others_reg);
        assert (u_conc.u_mt_formal_strobe_port_checker.run == u_conc.u_time_base.run_reg);
        if (u_conc.u_mt_formal_strobe_port_checker.strays != '0) begin
          assert (u_conc.u_mt_formal_strobe_port_checker.stray_phase ==
                  u_conc.u_time_base.lone_phase_reg);
        end
        if (u_conc.u_mt_formal_strobe_port_checker.run != '0) begin
          assert (u_conc.u_mt_formal_strobe_port_checker.run_phase ==
                  u_conc.u_time_base.candidate_reg);
        end
      end
    end
  end

endmodule
