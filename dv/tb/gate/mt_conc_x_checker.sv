// Unknown values on the outputs of a block started from X
`timescale 1ns / 1ps
module mt_conc_x_checker #(
    parameter int MAX_LINKS = 13
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    i2c_sda_oe,
    input logic [MAX_LINKS*32-1:0] m_link_data,
    input logic                    m_link_strobe
);

  // The outputs must be known from the second rising edge after rst_n falls.
  // i2c_sda_oe must already be low before that edge, while rst_n is low.
  localparam int KNOWN_AFTER_EDGES = 2;

  longint                    cycle = 0;
  int                        edges_since_fall = 0;
  bit                        reset_seen = 1'b0;
  longint                    checked = 0;
  longint                    frames = 0;

  // First cycle, last cycle and count of cycles with an unknown, per signal
  longint                    strobe_first = -1;
  longint                    strobe_last = -1;
  longint                    strobe_count = 0;
  longint                    sda_first = -1;
  longint                    sda_last = -1;
  longint                    sda_count = 0;
  longint                    word_first           [MAX_LINKS];
  longint                    word_last            [MAX_LINKS];
  longint                    word_count           [MAX_LINKS];
  logic   [MAX_LINKS*32-1:0] data_bits_seen = '0;

  initial begin
    foreach (word_first[k]) begin
      word_first[k] = -1;
      word_last[k]  = -1;
      word_count[k] = 0;
    end
  end

  always @(negedge rst_n) begin
    reset_seen = 1'b1;
    edges_since_fall = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_seen && edges_since_fall < KNOWN_AFTER_EDGES)
      edges_since_fall <= edges_since_fall + 1;
  end

  // Unknown bits of a value: 1 where the bit is X or Z
  function automatic logic [MAX_LINKS*32-1:0] unknown_bits(logic [MAX_LINKS*32-1:0] value);
    logic [MAX_LINKS*32-1:0] bits;
    foreach (bits[b]) bits[b] = $isunknown(value[b]);
    return bits;
  endfunction

  // Outputs settle after the rising edge, so they are sampled at the falling edge
  always @(negedge clk) begin
    logic [MAX_LINKS*32-1:0] bits;
    if (reset_seen) begin
      if (rst_n !== 1'b1 && i2c_sda_oe !== 1'b0) begin
        if (sda_first < 0) begin
          $error("i2c_sda_oe is %b at cycle %0d while rst_n is low", i2c_sda_oe, cycle);
          sda_first = cycle;
        end
        sda_last = cycle;
        sda_count++;
      end
    end
    if (reset_seen && edges_since_fall >= KNOWN_AFTER_EDGES) begin
      checked++;
      if (m_link_strobe === 1'b1) frames++;
      if ($isunknown(m_link_strobe)) begin
        if (strobe_first < 0) begin
          $error("m_link_strobe is %b at cycle %0d", m_link_strobe, cycle);
          strobe_first = cycle;
        end
        strobe_last = cycle;
        strobe_count++;
      end
      if (rst_n === 1'b1 && $isunknown(i2c_sda_oe)) begin
        if (sda_first < 0) begin
          $error("i2c_sda_oe is %b at cycle %0d", i2c_sda_oe, cycle);
          sda_first = cycle;
        end
        sda_last = cycle;
        sda_count++;
      end
      if ($isunknown(m_link_data)) begin
        bits = unknown_bits(m_link_data);
        data_bits_seen |= bits;
        for (int k = 0; k < MAX_LINKS; k++) begin
          if (bits[32*k+:32] != '0) begin
            if (word_first[k] < 0) begin
              $error("m_link_data link %0d is %h at cycle %0d", k, m_link_data[32*k+:32], cycle);
              word_first[k] = cycle;
            end
            word_last[k] = cycle;
            word_count[k]++;
          end
        end
      end
    end
  end

  // Summary for the log, pass or fail
  final begin
    $display("x check: %0d cycles checked from the second edge after rst_n fell, %0d frames",
             checked, frames);
    if (strobe_first >= 0)
      $display(
          "x check: m_link_strobe unknown in %0d cycles, %0d to %0d",
          strobe_count,
          strobe_first,
          strobe_last
      );
    if (sda_first >= 0)
      $display(
          "x check: i2c_sda_oe unknown or high in reset in %0d cycles, %0d to %0d",
          sda_count,
          sda_first,
          sda_last
      );
    for (int k = 0; k < MAX_LINKS; k++) begin
      if (word_first[k] >= 0)
        $display(
            "x check: m_link_data link %0d unknown in %0d cycles, %0d to %0d, bits %h",
            k,
            word_count[k],
            word_first[k],
            word_last[k],
            data_bits_seen[32*k+:32]
        );
    end
    if (checked == 0 || frames == 0) $error("x check: no frame was checked");
  end

endmodule

bind mt_conc mt_conc_x_checker #(
    .MAX_LINKS(MAX_LINKS)
) u_x_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .i2c_sda_oe   (i2c_sda_oe),
    .m_link_data  (m_link_data),
    .m_link_strobe(m_link_strobe)
);
