// One output frame per accepted crossing: m_link_strobe of the block exactly L cycles after each token start
`include "mt_defs.vh"

module strobe_harness (
    input logic                               clk,
    input logic                               rst_n,
    input logic [`MT_IN_LINKS*`MT_LINK_W-1:0] s_link_data,
    input logic                               s_link_strobe,
    input logic [             `MT_FCMD_W-1:0] s_fast_cmd,
    input logic                               i2c_scl,
    input logic                               i2c_sda_in,
    input logic [                        2:0] i2c_addr
);

  localparam int L = `MT_L;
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

  // Core reset as the ports see it: from rst_n low until the second edge that samples it high
  logic rst_n_1;
  logic rst_n_2;
  logic in_reset;

  always @(posedge clk) begin
    rst_n_1 <= rst_n;
    rst_n_2 <= rst_n_1;
  end

  assign in_reset = !(rst_n && rst_n_1 && rst_n_2);

  // Token starts of the last L cycles
  logic         token_start;
  logic [L-1:0] accepted_history;

  assign token_start = u_conc.tok_valid[0];

  always @(posedge clk) begin
    if (in_reset) begin
      accepted_history <= '0;
    end else begin
      accepted_history <= {accepted_history[L-2:0], token_start};
    end
  end

  // First cycle in reset; after it rst_n and the strobe are free
  logic started;

  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always @(posedge clk) begin
    if (started) begin
      assert (m_link_strobe == accepted_history[L-1]);
    end
  end

endmodule
