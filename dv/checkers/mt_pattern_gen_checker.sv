`include "mt_defs.vh"
// Bound checker for mt_pattern_gen: the read schedule, the window's port use and the restart
`include "mt_antecedent.svh"

module mt_pattern_gen_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic [         `MT_L:0] tok_valid,
    input logic [`MT_IN_LINKS-1:0] cfg_pattern_source,
    input logic                    pattern_copy,
    input logic [`MT_IN_LINKS-1:0] pattern_restart,
    input logic [`MT_IN_LINKS-1:0] pattern_restart_link,
    input logic                    pattern_win_read,
    input logic                    pattern_win_write,
    input logic                    gen_error_event,
    input logic                    slot_read,
    input logic                    port_en,
    input logic                    port_we,
    input logic [             6:0] port_addr,
    input logic [             3:0] entry_reg
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // One entry per slot: the parity row at position 3, then rows 0 to 5, all of one entry
  `MT_ANTECEDENT(mt_pattern_gen_checker, a_slot_rows, clk, !reset_seen || !rst_n,
                 slot_read && tok_valid[3])
  a_slot_rows :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) slot_read && tok_valid[3]
      |-> port_addr[2:0] == 3'd6 ##1 (slot_read && port_addr[2:0] == 3'd0 && $stable(
      entry_reg
  )) ##1 (slot_read && port_addr[2:0] == 3'd1) ##1 (slot_read && port_addr[2:0] == 3'd2)
      ##1 (slot_read && port_addr[2:0] == 3'd3) ##1 (slot_read && port_addr[2:0] == 3'd4)
      ##1 (slot_read && port_addr[2:0] == 3'd5 && $stable(
      entry_reg
  )) ##1 !slot_read);

  a_slot_read_positions :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) slot_read |->
      (|tok_valid[9:3]) && port_en && !port_we && port_addr[6:3] == entry_reg);

  // No window access while the generator owns the memory, and none during a slot read
  `MT_ANTECEDENT(mt_pattern_gen_checker, a_window_not_owned, clk, !reset_seen || !rst_n,
                 pattern_win_read || pattern_win_write)
  a_window_not_owned :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      pattern_win_read || pattern_win_write |-> cfg_pattern_source == '0 && !slot_read);

  // A byte write uses the port in four cycles: two reads, two writes
  `MT_ANTECEDENT(mt_pattern_gen_checker, a_rmw_cycles, clk, !reset_seen || !rst_n,
                 pattern_win_write)
  a_rmw_cycles :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pattern_win_write |->
      (port_en && !port_we) ##1 (port_en && !port_we && port_addr[2:0] == 3'd6) ##1
      (port_en && port_we) ##1 (port_en && port_we && port_addr[2:0] == 3'd6));

  // The restart acts on T + 1: at position 2 of the first token after the copy
  logic [`MT_IN_LINKS-1:0] restart_pending;
  logic                    restart_captured;

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_pending  <= '0;
      restart_captured <= 1'b0;
    end else if (pattern_copy) begin
      restart_pending  <= pattern_restart;
      restart_captured <= 1'b0;
    end else if (tok_valid[0]) begin
      restart_captured <= 1'b1;
    end else if (tok_valid[2] && restart_captured) begin
      restart_pending <= '0;
    end
  end

  `MT_ANTECEDENT(mt_pattern_gen_checker, a_restart_on_next, clk, !reset_seen || !rst_n,
                 pattern_restart_link != '0)
  a_restart_on_next :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pattern_restart_link ==
      ((tok_valid[2] && restart_captured) ? restart_pending : '0));

  a_event_position :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) gen_error_event |->
      tok_valid[`MT_TP_GEN_COUNT]);

endmodule

bind mt_pattern_gen mt_pattern_gen_checker u_mt_pattern_gen_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tok_valid           (tok_valid),
    .cfg_pattern_source  (cfg_pattern_source),
    .pattern_copy        (pattern_copy),
    .pattern_restart     (pattern_restart),
    .pattern_restart_link(pattern_restart_link),
    .pattern_win_read    (pattern_win_read),
    .pattern_win_write   (pattern_win_write),
    .gen_error_event     (gen_error_event),
    .slot_read           (slot_read),
    .port_en             (port_en),
    .port_we             (port_we),
    .port_addr           (port_addr),
    .entry_reg           (entry_reg)
);
