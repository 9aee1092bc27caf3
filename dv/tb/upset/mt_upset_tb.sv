// Upset injection around the top-level testbench
`timescale 1ns / 1ps
`include "mt_defs.vh"

module mt_upset_tb #(
    parameter int MAX_LINKS = 13,
    parameter int ACC_W     = 16,
    parameter int BUF_DEPTH = 12
);
  import mt_tb_pkg::*;

  localparam int SLOT = `MT_SLOT_CYCLES;

  mt_conc_tb #(
      .WITH_DUT (1),
      .MAX_LINKS(MAX_LINKS),
      .ACC_W    (ACC_W),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_tb ();

  // The injection list of this run: UPSETS, upset_at[], check_from, finish_at,
  // and the tasks flip() and unflip(), one case item per injection
  logic [1023:0] held;

  `include "mt_upset_list.svh"

  // Expected frames, read again here because the scoreboard keeps its own private
  bit [FRAME_BITS-1:0] expected_frame [longint];
  int log_fd;

  function automatic void load_expected(string path);
    int     fd;
    string  line;
    string  words [$];
    longint at;
    bit [FRAME_BITS-1:0] frame;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read the expected file %s", path);
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      mt_tb_log::split(line, words);
      if (words.size() != 2 + MAX_LINKS || words[0] != "frame") continue;
      at = words[1].atoi();
      frame = '0;
      for (int k = 0; k < MAX_LINKS; k++) frame[32*k+:32] = words[2+k].atohex();
      expected_frame[at] = frame;
    end
    $fclose(fd);
  endfunction

  function automatic bit flagged(bit [FRAME_BITS-1:0] got, bit [FRAME_BITS-1:0] want);
    int got_flags;
    int want_flags;
    if (u_tb.active == null || !u_tb.active.field_enable[`MT_FIELD_FLAGS]) return 1'b0;
    got_flags  = u_tb.active.field_value(got, `MT_FIELD_FLAGS);
    want_flags = u_tb.active.field_value(want, `MT_FIELD_FLAGS);
    return (got_flags & ~want_flags) != 0;
  endfunction

  function automatic bit [MAX_LINKS-1:0] links_differ(bit [FRAME_BITS-1:0] got, bit [FRAME_BITS-1:0] want);
    bit [MAX_LINKS-1:0] differ;
    for (int k = 0; k < MAX_LINKS; k++) differ[k] = got[32*k+:32] != want[32*k+:32];
    return differ;
  endfunction

  // Frame monitor: every strobe against the expected file, and the words
  // held for the rest of the slot
  bit [FRAME_BITS-1:0] last_frame;
  bit [FRAME_BITS-1:0] last_expected;
  longint              last_strobe = -1;
  string               last_layout = "";

  // Packing table of the frames, for the runner's record stream and frame CRC
  function automatic string table_words(mt_tb_config layout);
    string text;
    if (layout == null) return "";
    text = $sformatf("%0d %0d %0d", layout.mode, layout.payload_cap, layout.out_links);
    for (int kind = 0; kind < `MT_FIELDS; kind++)
      text = {text, $sformatf(" %0d %0d", layout.field_start[kind], layout.field_enable[kind])};
    return text;
  endfunction

  function automatic string layout_words();
    return table_words(u_tb.active);
  endfunction

  // The testbench's own timeline of tables, which gives the first frame of
  // each. The active copy follows a commit only after that frame.
  mt_tb_config last_table;

  always @(negedge u_tb.clk) begin
    if (log_fd != 0 && u_tb.crc_table_of.size() > 0 && u_tb.crc_table_of[$] != last_table) begin
      last_table = u_tb.crc_table_of[$];
      $fdisplay(log_fd, "table %0d %s", u_tb.crc_table_from[$], table_words(last_table));
    end
  end

  always @(negedge u_tb.clk) begin
    bit [FRAME_BITS-1:0] frame;
    longint at;
    at = u_tb.cycle;
    if (log_fd != 0 && at >= check_from) begin
      frame = '0;
      frame[MAX_LINKS*32-1:0] = u_tb.m_link_data;
      if (u_tb.m_link_strobe === 1'b1) begin
        if (layout_words() != last_layout) begin
          last_layout = layout_words();
          $fdisplay(log_fd, "layout %0d %s", at, last_layout);
        end
        if (!expected_frame.exists(at)) begin
          $fdisplay(log_fd, "extra %0d", at);
        end else begin
          if (frame != expected_frame[at])
            $fdisplay(log_fd, "bad %0d %0d %h %h", at, flagged(frame, expected_frame[at]),
                      links_differ(frame, expected_frame[at]), frame);
          last_expected = expected_frame[at];
        end
        last_frame  = frame;
        last_strobe = at;
      end else if (u_tb.m_link_strobe !== 1'b0) begin
        $fdisplay(log_fd, "xstrobe %0d", at);
      end else begin
        if (expected_frame.exists(at)) $fdisplay(log_fd, "missing %0d", at);
        if (last_strobe >= 0 && at - last_strobe < SLOT && frame != last_frame)
          $fdisplay(log_fd, "hold %0d %0d %h %h", at, flagged(frame, last_expected),
                    links_differ(frame, last_frame), frame);
      end
      if (u_tb.g_dut.u_dut.u_cfg_rad.config_upset_reg === 1'b1 ||
          u_tb.g_dut.u_dut.u_cfg_rad.control_upset_reg === 1'b1)
        $fdisplay(log_fd, "upset %0d %0d %0d", at, u_tb.g_dut.u_dut.u_cfg_rad.config_upset_reg,
                  u_tb.g_dut.u_dut.u_cfg_rad.control_upset_reg);
    end
  end

  // Injections: the copy holds its inverted bit from just after the falling
  // edge to just before the rising edge, so exactly one clock edge loads from
  // the flipped value, as after a real upset of the stored bit.
  initial begin
    string path;
    if (!$value$plusargs("expected=%s", path)) path = "expected.txt";
    load_expected(path);
    if (!$value$plusargs("upset_log=%s", path)) path = "upsets.log";
    log_fd = $fopen(path, "w");
    if (log_fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(log_fd, "start %0d %0d", check_from, UPSETS);
    for (int index = 0; index < UPSETS; index++) begin
      while (u_tb.cycle < upset_at[index]) @(negedge u_tb.clk);
      #0.1;
      flip(index);
      $fdisplay(log_fd, "inject %0d %0d", index, u_tb.cycle);
      #0.8;
      unflip(index);
    end
    while (u_tb.cycle < finish_at) @(negedge u_tb.clk);
    // The scoreboard lists only its first mismatches. Its count, taken once
    // this edge's checks have run, tells whether any mismatch other than the
    // frames' went unlisted.
    #0.2;
    $fdisplay(log_fd, "errors %0d %0d", u_tb.cycle, mt_tb_pkg::tb_log.errors);
    $fdisplay(log_fd, "done %0d", u_tb.cycle);
    $fclose(log_fd);
    log_fd = 0;
    $finish;
  end

endmodule
