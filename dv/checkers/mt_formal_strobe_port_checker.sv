// One output frame per accepted crossing, with acceptance decided from the strobe pin alone
`include "mt_defs.vh"

module mt_formal_strobe_port_checker (
    input logic clk,
    input logic rst_n,
    input logic s_link_strobe,
    input logic m_link_strobe
);

  localparam int L = `MT_L;
  localparam int PHASE_W = 4;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(`MT_SLOT_CYCLES - 1);
  localparam logic [1:0] RUN_RELOCK = 2'd3;
  localparam logic [1:0] STRAYS_MANY = 2'd2;

  // Core reset as seen at the ports: from rst_n low to the second edge that samples it high
  logic rst_n_1;
  logic rst_n_2;
  logic in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_1 <= 1'b0;
      rst_n_2 <= 1'b0;
    end else begin
      rst_n_1 <= 1'b1;
      rst_n_2 <= rst_n_1;
    end
  end

  assign in_reset = !(rst_n && rst_n_1 && rst_n_2);

  // Slot phase as the pins show it. The first strobe after reset locks the phase,
  // and a token starts at every later phase 0.
  logic               locked;
  logic [PHASE_W-1:0] phase;
  logic               accepted;

  assign accepted = !in_reset && locked && phase == '0;

  // Strobes of the open slot. A slot begun by a lock or relock counts as one with
  // a strobe at phase 0, so it never counts towards a relock.
  logic               zero_seen;
  logic [        1:0] strays;
  logic [PHASE_W-1:0] stray_phase;

  // Closed slots in a row with no strobe at phase 0 and one strobe, at run_phase
  logic [        1:0] run;
  logic [PHASE_W-1:0] run_phase;
  logic               lone;
  logic               relock;

  assign lone = !zero_seen && strays == 2'd1;
  assign relock = !in_reset && locked && phase != '0 && s_link_strobe && !zero_seen &&
      strays == '0 && run == RUN_RELOCK && run_phase == phase;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      locked <= 1'b0;
      phase <= '0;
      zero_seen <= 1'b1;
      strays <= '0;
      stray_phase <= '0;
      run <= '0;
      run_phase <= '0;
    end else if (!locked) begin
      if (s_link_strobe) begin
        locked <= 1'b1;
        phase <= PHASE_W'(1);
        zero_seen <= 1'b1;
        strays <= '0;
        run <= '0;
      end
    end else if (relock) begin
      phase <= PHASE_W'(1);
      zero_seen <= 1'b1;
      strays <= '0;
      run <= '0;
    end else begin
      phase <= (phase == LAST_PHASE) ? '0 : phase + 1'b1;

      // Close the last slot at phase 0 and open the next
      if (phase == '0) begin
        zero_seen <= s_link_strobe;
        strays <= '0;
        if (!lone) begin
          run <= '0;
        end else if (run != '0 && run_phase == stray_phase) begin
          run <= (run == RUN_RELOCK) ? RUN_RELOCK : run + 1'b1;
        end else begin
          run <= 2'd1;
          run_phase <= stray_phase;
        end
      end else if (s_link_strobe) begin
        if (strays == '0) begin
          stray_phase <= phase;
        end
        if (strays != STRAYS_MANY) begin
          strays <= strays + 1'b1;
        end
      end
    end
  end

  // Crossings accepted in the last L cycles. The check waits for the first reset,
  // so history_known starts low here rather than at a random value.
  logic [L-1:0] accepted_history;
  logic         history_known = 1'b0;
  logic         expected;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      accepted_history <= '0;
      history_known <= 1'b1;
    end else begin
      accepted_history <= {accepted_history[L-2:0], accepted};
    end
  end

  assign expected = accepted_history[L-1];

  // The proof takes the same check as an immediate assertion, which Yosys reads
`ifdef FORMAL
  always @(posedge clk) begin
    if (history_known) begin
      assert (m_link_strobe == expected);
    end
  end
`else
  a_formal_strobe_port :
  assert property (@(posedge clk) history_known |-> m_link_strobe == expected)
  else
    $error(
        "m_link_strobe %b, pin crossing accepted L cycles ago %b", $sampled(m_link_strobe), expected
    );
`endif

endmodule

bind mt_conc mt_formal_strobe_port_checker u_mt_formal_strobe_port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_link_strobe(s_link_strobe),
    .m_link_strobe(m_link_strobe)
);
