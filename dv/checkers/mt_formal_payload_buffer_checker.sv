// Payload buffer bound and truncation, the twins of the buffer's proof
`include "mt_defs.vh"

module mt_formal_payload_buffer_checker #(
    parameter int BUF_DEPTH = 12,
    parameter int OCC_W     = 13
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic [                                  `MT_L:0] tok_valid,
    input logic [                           `MT_MODE_W-1:0] cfg_buf_mode,
    input logic [                            `MT_CAP_W-1:0] cfg_buf_payload_cap,
    input logic [`MT_REC_EMPTY_W+`MT_CELLS*`MT_ECODE_W-1:0] record,
    input logic                                             buf_trunc,
    input logic [                                OCC_W-1:0] occupancy,
    input logic                                             append,
    input logic [                        `MT_REC_COUNT_W-1:0] cut,
    input logic                                             cut_short
);

  localparam int CNUM_W = `MT_CNUM_W;
  localparam int COUNT_W = `MT_REC_COUNT_W;
  localparam int OUT_POS = `MT_TP_PAYLOAD;

  a_formal_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid[OUT_POS+1] && cfg_buf_mode == `MT_MODE_THRESHOLD |->
      int'(occupancy) <= BUF_DEPTH * int'(cfg_buf_payload_cap))
  else $error("occupancy %0d above BUF_DEPTH x P", $sampled(occupancy));

  a_formal_cut_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid[OUT_POS] && append && cut != record[CNUM_W+:COUNT_W] |-> cut_short && buf_trunc)
  else $error("record cut without its flag and the frame flag");

endmodule

bind mt_payload_buffer mt_formal_payload_buffer_checker #(
    .BUF_DEPTH(BUF_DEPTH),
    .OCC_W    (OCC_W)
) u_mt_formal_payload_buffer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tok_valid          (tok_valid),
    .cfg_buf_mode       (cfg_buf_mode),
    .cfg_buf_payload_cap(cfg_buf_payload_cap),
    .record             (record),
    .buf_trunc          (buf_trunc),
    .occupancy          (occupancy),
    .append             (append),
    .cut                (cut),
    .cut_short          (cut_short)
);
