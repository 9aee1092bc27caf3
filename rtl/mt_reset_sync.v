// Reset synchronizer: three two-flop chains, asserted asynchronously, released synchronously, 2-of-3 vote.
(* keep_hierarchy = "yes" *)
module mt_reset_sync (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync,
    output wire mismatch
);

  (* keep = "true" *)
  reg  chain_a_meta_reg;
  (* keep = "true" *)
  reg  chain_a_sync_reg;
  (* keep = "true" *)
  reg  chain_b_meta_reg;
  (* keep = "true" *)
  reg  chain_b_sync_reg;
  (* keep = "true" *)
  reg  chain_c_meta_reg;
  (* keep = "true" *)
  reg  chain_c_sync_reg;

  wire vote;

  // Released on the 2nd rising clk edge that samples rst_n_async high: the 1 must pass both flops of a chain.
  assign vote = (chain_a_sync_reg & chain_b_sync_reg) | (chain_a_sync_reg & chain_c_sync_reg) |
      (chain_b_sync_reg & chain_c_sync_reg);
  assign rst_n_sync = vote;
  assign mismatch = (chain_a_sync_reg ^ chain_b_sync_reg) | (chain_a_sync_reg ^ chain_c_sync_reg);

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain_a_meta_reg <= 1'b0;
      chain_a_sync_reg <= 1'b0;
    end else begin
      chain_a_meta_reg <= 1'b1;
      chain_a_sync_reg <= chain_a_meta_reg;
    end
  end

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain_b_meta_reg <= 1'b0;
      chain_b_sync_reg <= 1'b0;
    end else begin
      chain_b_meta_reg <= 1'b1;
      chain_b_sync_reg <= chain_b_meta_reg;
    end
  end

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain_c_meta_reg <= 1'b0;
      chain_c_sync_reg <= 1'b0;
    end else begin
      chain_c_meta_reg <= 1'b1;
      chain_c_sync_reg <= chain_c_meta_reg;
    end
  end

endmodule
