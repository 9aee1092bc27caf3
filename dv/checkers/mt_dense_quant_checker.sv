// Invariants of the dense layer and quantizer
`include "mt_defs.vh"
`include "mt_antecedent.svh"

module mt_dense_quant_checker (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                         `MT_L:0] tok_valid,
    input logic [                    `MT_LW_W-1:0] cfg_latent_width,
    input logic [`MT_LATENTS*`MT_LATENT_MAX_W-1:0] latent
);

  // Off until the first reset, because the state before it is random
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int L = `MT_L;
  localparam int SLOT = `MT_SLOT_CYCLES;
  localparam int LATENTS = `MT_LATENTS;
  localparam int LATENT_W = `MT_LATENT_MAX_W;
  localparam int FIRST_POS = `MT_TP_DENSE;
  localparam int VALID_POS = `MT_TP_LATENT;
  localparam int LOAD_POS = VALID_POS - 1;
  localparam int LAST_POS = VALID_POS + SLOT - 1;
  localparam int TAIL = LAST_POS - L;

  // The window runs past the token line, so we extend the line here.
  logic [TAIL-1:0] tail_reg;
  logic [LAST_POS-VALID_POS-1:0] window_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_reg <= '0;
    end else begin
      tail_reg <= {tail_reg[TAIL-2:0], tok_valid[L]};
    end
  end

  // Tokens at positions 59 to 70
  assign window_tokens = {tail_reg, tok_valid[L:VALID_POS+1]};

  function automatic bit within_limit(input logic [LATENTS*LATENT_W-1:0] value,
                                      input logic [`MT_LW_W-1:0] width);
    within_limit = 1'b1;
    for (int j = 0; j < LATENTS; j++) begin
      if (int'(value[j*LATENT_W+:LATENT_W]) > (1 << width) - 1) begin
        within_limit = 1'b0;
      end
    end
  endfunction

  // Tokens one slot apart over the unit's positions
  property p_token_spacing;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        tok_valid[FIRST_POS] |-> !(|tok_valid[FIRST_POS+SLOT-1:FIRST_POS+1]);
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_token_spacing, clk, !rst_n || !reset_seen,
                 tok_valid[FIRST_POS])
  a_token_spacing :
  assert property (p_token_spacing)
  else $error("two tokens closer than a slot inside the dense positions");

  // Stable over the validity window
  property p_window_stable;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |window_tokens |-> $stable(
        latent
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_window_stable, clk, !rst_n || !reset_seen,
                 |window_tokens)
  a_window_stable :
  assert property (p_window_stable)
  else $error("latent changed inside its validity window");

  // Changes only after the load position
  property p_load_only;
    @(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) && !$past(
        tok_valid[LOAD_POS]
    ) |-> $stable(
        latent
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_load_only, clk, !rst_n || !reset_seen, $past(rst_n)
                 && !$past(tok_valid[LOAD_POS]))
  a_load_only :
  assert property (p_load_only)
  else $error("latent changed without a load");

  // Within 2^LW - 1 while the dense copy of LATENT_WIDTH is still this crossing's
  property p_within_limit;
    @(posedge clk) disable iff (!rst_n || !reset_seen) |tok_valid[FIRST_POS+SLOT-1:VALID_POS] |-> within_limit(
        latent, cfg_latent_width
    );
  endproperty
  `MT_ANTECEDENT(mt_dense_quant_checker, a_within_limit, clk, !rst_n || !reset_seen,
                 |tok_valid[FIRST_POS+SLOT-1:VALID_POS])
  a_within_limit :
  assert property (p_within_limit)
  else $error("latent above 2^LW - 1 (LW %0d)", cfg_latent_width);

endmodule

bind mt_dense_quant mt_dense_quant_checker u_dense_quant_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(tok_valid),
    .cfg_latent_width(cfg_latent_width),
    .latent(latent)
);
