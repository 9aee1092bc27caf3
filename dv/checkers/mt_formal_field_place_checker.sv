// The field shifter puts every bit of a field at its start bit, and the packed frame holds every
// enabled field at its own bits, the twins of the field proofs
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_formal_field_place_checker #(
    parameter int VALUE_W = 8,
    parameter int FRAME_W = 416
) (
    input logic                   clk,
    input logic                   low_load,
    input logic                   mid_load,
    input logic [    VALUE_W-1:0] value,
    input logic [`MT_START_W-1:0] start,
    input logic [    FRAME_W-1:0] placed
);

  localparam int START_W = `MT_START_W;
  localparam int WIDE_W = FRAME_W + (1 << START_W);

  // Value and start through the two loads
  logic [VALUE_W-1:0] low_value;
  logic [VALUE_W-1:0] mid_value;
  logic [START_W-1:0] low_start;
  logic [START_W-1:0] mid_start;
  logic               low_valid;
  logic               mid_valid;
  logic [ WIDE_W-1:0] expected;

  // The shifter has no reset, so the checker starts empty by its own initial value
  initial begin
    low_valid = 1'b0;
    mid_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (low_load) begin
      low_value <= value;
      low_start <= start;
      low_valid <= 1'b1;
    end
    if (mid_load) begin
      mid_value <= low_value;
      mid_start <= low_start;
      mid_valid <= low_valid;
    end
  end

  assign expected = WIDE_W'(mid_value) << start;

  // A start changed between the loads mixes two tables, which only a commit mid-token can do
  `MT_ANTECEDENT(mt_formal_field_place_checker, a_field_at_start, clk, 1'b0,
                 mid_valid && start == mid_start)
  a_field_at_start :
  assert property (@(posedge clk) mid_valid && start == mid_start |-> placed == expected[FRAME_W-1:0])
  else $error("field placed at the wrong bits for start %0d", $sampled(start));

endmodule

bind mt_field_place mt_formal_field_place_checker #(
    .VALUE_W(VALUE_W),
    .FRAME_W(FRAME_W)
) u_mt_formal_field_place_checker (
    .clk     (clk),
    .low_load(low_load),
    .mid_load(mid_load),
    .value   (value),
    .start   (start),
    .placed  (placed)
);

// Every enabled field of a data frame holds its own value at its start bits, for a table that the
// check passes, the twin of the frame proof
module mt_formal_field_frame_checker #(
    parameter int MAX_LINKS     = 13,
    parameter int BUF_PAYLOAD_W = 409
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                         `MT_L:0] tok_valid,
    input logic                                    pack_strobe_err,
    input logic                                    pack_link_err,
    input logic [                  `MT_CNUM_W-1:0] crossing_number,
    input logic [                   `MT_SUM_W-1:0] module_sum,
    input logic                                    zero_sum,
    input logic [`MT_LATENTS*`MT_LATENT_MAX_W-1:0] latent,
    input logic [            `MT_BC_PAYLOAD_W-1:0] bc_payload,
    input logic [           `MT_STC_PAYLOAD_W-1:0] stc_payload,
    input logic [           `MT_RAW_PAYLOAD_W-1:0] raw_payload,
    input logic [               BUF_PAYLOAD_W-1:0] buf_payload,
    input logic [               `MT_POINTER_W-1:0] buf_pointer,
    input logic                                    buf_trunc,
    input logic                                    buf_record,
    input logic                                    buf_record_cut,
    input logic [                `MT_REPORT_W-1:0] upset_report,
    input logic [                  `MT_MODE_W-1:0] cfg_mode,
    input logic [                    `MT_LW_W-1:0] cfg_latent_width,
    input logic [                  `MT_BC_N_W-1:0] cfg_bc_n,
    input logic [             `MT_OUT_LINKS_W-1:0] cfg_out_links,
    input logic [                `MT_HEADER_W-1:0] cfg_header,
    input logic [      `MT_FIELDS*`MT_START_W-1:0] cfg_field_start,
    input logic [                  `MT_FIELDS-1:0] cfg_field_enable,
    input logic [                 `MT_START_W-1:0] cfg_payload_cap,
    input logic                                    frame_training,
    input logic [        MAX_LINKS*`MT_LINK_W-1:0] m_link_data
);

  localparam int L = `MT_L;
  localparam int FIELDS = `MT_FIELDS;
  localparam int START_W = `MT_START_W;
  localparam int FRAME_W = MAX_LINKS * `MT_LINK_W;
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int PAIR_W = `MT_BC_PAIR_W;
  localparam int DATA_W = `MT_RAW_PAYLOAD_W > FRAME_W ? `MT_RAW_PAYLOAD_W : FRAME_W;
  localparam int VALUE_POS = `MT_TP_PACK;
  localparam int BUFFER_POS = `MT_TP_PAYLOAD;
  localparam int TABLE_W = `MT_MODE_W + `MT_LW_W + `MT_BC_N_W + `MT_OUT_LINKS_W + `MT_HEADER_W +
      FIELDS * (START_W + 1) + START_W;

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  function automatic logic [`MT_SCODE_W-1:0] sum_code(input logic [`MT_SUM_W-1:0] energy);
    sum_code = energy[`MT_SCODE_W-1:0];
    for (int lead = 3; lead < `MT_SUM_W; lead++) begin
      if (energy[lead]) begin
        sum_code = {5'(lead - 2), energy[lead-1-:3]};
      end
    end
  endfunction

  // Payload of the modes that do not take it from the buffer, zero above its width
  logic [DATA_W-1:0] data_payload;

  always_comb begin
    data_payload = '0;
    case (cfg_mode)
      3'd2: begin
        for (int pair = 0; pair < int'(cfg_bc_n) && pair < `MT_BC_N_MAX; pair++) begin
          data_payload[pair*PAIR_W+:PAIR_W] = bc_payload[pair*PAIR_W+:PAIR_W];
        end
      end
      3'd3: data_payload[`MT_STC_PAYLOAD_W-1:0] = stc_payload;
      3'd4: data_payload[`MT_RAW_PAYLOAD_W-1:0] = raw_payload;
      default: begin
        for (int index = 0; index < LATENTS; index++) begin
          for (int bit_index = 0; bit_index < int'(cfg_latent_width); bit_index++) begin
            data_payload[index*int'(cfg_latent_width)+bit_index] = latent[index*LATENT_W+bit_index];
          end
        end
      end
    endcase
  end

  // The table and its check, as the packing table check states it
  logic [TABLE_W-1:0] table_now;
  int                 width      [FIELDS];
  int                 start      [FIELDS];
  int                 mode_width;
  logic               table_valid;

  assign table_now = {
    cfg_mode,
    cfg_latent_width,
    cfg_bc_n,
    cfg_out_links,
    cfg_header,
    cfg_field_start,
    cfg_field_enable,
    cfg_payload_cap
  };

  always_comb begin
    width[`MT_FIELD_HEADER] = `MT_HEADER_W;
    width[`MT_FIELD_TAG] = `MT_CNUM_W;
    width[`MT_FIELD_MODE] = `MT_MODE_W;
    width[`MT_FIELD_FLAGS] = `MT_FLAGS_W;
    width[`MT_FIELD_SUM] = `MT_SCODE_W;
    width[`MT_FIELD_POINTER] = `MT_POINTER_W;
    width[`MT_FIELD_PAYLOAD] = int'(cfg_payload_cap);
    width[`MT_FIELD_CRC] = `MT_CRC_W;
    width[`MT_FIELD_REPORT] = `MT_REPORT_W;
    for (int kind = 0; kind < FIELDS; kind++) begin
      start[kind] = int'(cfg_field_start[kind*START_W+:START_W]);
    end
    case (cfg_mode)
      3'd1: mode_width = int'(cfg_payload_cap);
      3'd2: mode_width = PAIR_W * int'(cfg_bc_n);
      3'd3: mode_width = `MT_STC_PAYLOAD_W;
      3'd4: mode_width = `MT_RAW_PAYLOAD_W;
      default: mode_width = LATENTS * int'(cfg_latent_width);
    endcase
    table_valid = cfg_latent_width >= `MT_LW_MIN && cfg_latent_width <= `MT_LW_MAX &&
        cfg_bc_n >= `MT_BC_N_MIN && cfg_bc_n <= `MT_BC_N_MAX && cfg_out_links >= 1 &&
        int'(cfg_out_links) <= MAX_LINKS && cfg_field_enable[`MT_FIELD_PAYLOAD] &&
        mode_width <= int'(cfg_payload_cap) &&
        !(cfg_field_enable[`MT_FIELD_CRC] && start[`MT_FIELD_CRC] % `MT_CRC_ALIGN != 0);
    for (int kind = 0; kind < FIELDS; kind++) begin
      if (cfg_field_enable[kind] && start[kind] + width[kind] > `MT_LINK_W * int'(cfg_out_links)) begin
        table_valid = 1'b0;
      end
      for (int other = kind + 1; other < FIELDS; other++) begin
        if (cfg_field_enable[kind] && cfg_field_enable[other] && width[kind] != 0 &&
            start[kind] + width[kind] > start[other] && start[other] + width[other] > start[kind]) begin
          table_valid = 1'b0;
        end
      end
    end
  end

  // Values of the token's frame: the crossing's at VALUE_POS, the buffer's at BUFFER_POS
  logic [     `MT_CNUM_W-1:0] tag_value;
  logic [    `MT_SCODE_W-1:0] sum_value;
  logic                       link_value;
  logic                       zero_value;
  logic                       strobe_value;
  logic                       training_value;
  logic [        FRAME_W-1:0] data_value;
  logic [        TABLE_W-1:0] table_value;
  logic                       buffer_seen;
  logic [  BUF_PAYLOAD_W-1:0] buffer_value;
  logic                       buffer_within_cap;
  logic [  `MT_POINTER_W-1:0] buffer_pointer_value;
  logic                       trunc_value;
  logic                       record_value;
  logic                       cut_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_seen <= 1'b0;
    end else begin
      if (tok_valid[VALUE_POS]) begin
        tag_value      <= crossing_number;
        sum_value      <= sum_code(module_sum);
        link_value     <= pack_link_err;
        zero_value     <= zero_sum;
        strobe_value   <= pack_strobe_err;
        training_value <= frame_training;
        data_value     <= data_payload[FRAME_W-1:0];
        table_value    <= table_now;
        buffer_seen    <= 1'b0;
      end
      if (tok_valid[BUFFER_POS]) begin
        buffer_seen          <= 1'b1;
        buffer_value         <= buf_payload;
        buffer_within_cap    <= (buf_payload >> cfg_payload_cap) == '0;
        buffer_pointer_value <= buf_pointer;
        trunc_value          <= buf_trunc;
        record_value         <= buf_record;
        cut_value            <= buf_record_cut;
      end
    end
  end

  // Regions pulsed from the previous data frame's capture, or from the first cycle after reset, up
  // to the cycle before this frame's capture
  logic [`MT_REPORT_W-1:0] window_regions;
  logic [`MT_REPORT_W-1:0] report_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_regions <= '0;
    end else if (tok_valid[BUFFER_POS] && !training_value) begin
      report_value   <= window_regions;
      window_regions <= upset_report;
    end else begin
      window_regions <= window_regions | upset_report;
    end
  end

  // Expected fields, from the tables of the Frame and Payloads sections
  logic                     auto_mode;
  logic                     record_frame;
  logic                     buffer_payload;
  logic [   `MT_MODE_W-1:0] mode_expect;
  logic [  `MT_FLAGS_W-1:0] flags_expect;
  logic [`MT_POINTER_W-1:0] pointer_expect;
  logic [      FRAME_W-1:0] payload_expect;
  logic [      FRAME_W-1:0] expect_value   [FIELDS];
  logic                     checkable;
  logic                     frame_right;

  assign auto_mode = cfg_mode == 3'd6 || cfg_mode == 3'd7;
  assign record_frame = auto_mode && record_value;
  assign buffer_payload = cfg_mode == 3'd1 || record_frame;

  always_comb begin
    mode_expect = cfg_mode;
    if (record_frame) begin
      mode_expect = 3'd6;
    end else if (cfg_mode == 3'd6) begin
      mode_expect = 3'd0;
    end else if (cfg_mode == 3'd7) begin
      mode_expect = 3'd5;
    end
    flags_expect = {strobe_value, trunc_value || (record_frame && cut_value), zero_value, link_value};
    pointer_expect = cfg_mode == 3'd1 ? buffer_pointer_value : record_frame ? '0 : `MT_POINTER_NONE;
    payload_expect = buffer_payload ? FRAME_W'(buffer_value) : data_value;
    expect_value[`MT_FIELD_HEADER] = FRAME_W'(cfg_header);
    expect_value[`MT_FIELD_TAG] = FRAME_W'(tag_value);
    expect_value[`MT_FIELD_MODE] = FRAME_W'(mode_expect);
    expect_value[`MT_FIELD_FLAGS] = FRAME_W'(flags_expect);
    expect_value[`MT_FIELD_SUM] = FRAME_W'(sum_value);
    expect_value[`MT_FIELD_POINTER] = FRAME_W'(pointer_expect);
    expect_value[`MT_FIELD_PAYLOAD] = payload_expect;
    expect_value[`MT_FIELD_CRC] = '0;
    expect_value[`MT_FIELD_REPORT] = FRAME_W'(report_value);

    checkable = buffer_seen && !training_value && table_valid && table_now == table_value &&
        (!buffer_payload || buffer_within_cap);
    frame_right = 1'b1;
    // The CRC field's value is the packer checker's a_crc_field
    for (int kind = 0; kind < FIELDS; kind++) begin
      if (kind != `MT_FIELD_CRC && cfg_field_enable[kind] && ((m_link_data >> start[kind]) &
                                     ~({FRAME_W{1'b1}} << width[kind])) != expect_value[kind]) begin
        frame_right = 1'b0;
      end
    end
  end

  `MT_ANTECEDENT(mt_formal_field_frame_checker, a_fields_in_frame, clk, !rst_n || !reset_seen,
                 tok_valid[L] && checkable)
  a_fields_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tok_valid[L] && checkable |-> frame_right)
  else $error("a field of the frame of crossing %0d does not hold its value (mode %0d, mode field %0d)",
              $sampled(tag_value), $sampled(cfg_mode), $sampled(mode_expect));

endmodule

bind mt_packer mt_formal_field_frame_checker #(
    .MAX_LINKS    (MAX_LINKS),
    .BUF_PAYLOAD_W(BUF_PAYLOAD_W)
) u_mt_formal_field_frame_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tok_valid       (tok_valid),
    .pack_strobe_err (pack_strobe_err),
    .pack_link_err   (pack_link_err),
    .crossing_number (crossing_number),
    .module_sum      (module_sum),
    .zero_sum        (zero_sum),
    .latent          (latent),
    .bc_payload      (bc_payload),
    .stc_payload     (stc_payload),
    .raw_payload     (raw_payload),
    .buf_payload     (buf_payload),
    .buf_pointer     (buf_pointer),
    .buf_trunc       (buf_trunc),
    .buf_record      (buf_record),
    .buf_record_cut  (buf_record_cut),
    .upset_report    (upset_report),
    .cfg_mode        (cfg_mode),
    .cfg_latent_width(cfg_latent_width),
    .cfg_bc_n        (cfg_bc_n),
    .cfg_out_links   (cfg_out_links),
    .cfg_header      (cfg_header),
    .cfg_field_start (cfg_field_start),
    .cfg_field_enable(cfg_field_enable),
    .cfg_payload_cap (cfg_payload_cap),
    .frame_training  (frame_training),
    .m_link_data     (m_link_data)
);
