// Reset synchronizer: three two-flop chains, asserted asynchronously, released synchronously, 2-of-3 vote.
// Each chain also carries two settle flops that shift the voted release along. The chains can release
// one edge apart at a clean release, so their mismatch is only reported once the voted second settle
// stage is high, two cycles after the voted release. A disagreement among the settle flops is always
// reported.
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

  (* keep = "true" *)
  reg  settle_a_first_reg;
  (* keep = "true" *)
  reg  settle_a_second_reg;
  (* keep = "true" *)
  reg  settle_b_first_reg;
  (* keep = "true" *)
  reg  settle_b_second_reg;
  (* keep = "true" *)
  reg  settle_c_first_reg;
  (* keep = "true" *)
  reg  settle_c_second_reg;

  wire vote;
  wire settled;
  wire chain_mismatch;
  wire settle_mismatch;

  // Released on the 2nd rising clk edge that samples rst_n_async high: the 1 must pass both flops of a chain.
  assign vote = (chain_a_sync_reg & chain_b_sync_reg) | (chain_a_sync_reg & chain_c_sync_reg) |
      (chain_b_sync_reg & chain_c_sync_reg);
  assign rst_n_sync = vote;

  assign settled = (settle_a_second_reg & settle_b_second_reg) |
      (settle_a_second_reg & settle_c_second_reg) | (settle_b_second_reg & settle_c_second_reg);

  // Mismatch
  assign chain_mismatch = (chain_a_sync_reg ^ chain_b_sync_reg) | (chain_a_sync_reg ^ chain_c_sync_reg);
  assign settle_mismatch = (settle_a_first_reg ^ settle_b_first_reg) |
      (settle_a_first_reg ^ settle_c_first_reg) | (settle_a_second_reg ^ settle_b_second_reg) |
      (settle_a_second_reg ^ settle_c_second_reg);
  assign mismatch = (chain_mismatch & settled) | settle_mismatch;

  // Chains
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

  // Settle flops
  // Every first stage loads the vote rather than its own chain, so a chain that releases an edge late
  // leaves the three settle chains in step. Their clear is released with the chains' and is not timed,
  // which is safe because they load 0, their reset value, until the vote rises.
  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      settle_a_first_reg  <= 1'b0;
      settle_a_second_reg <= 1'b0;
    end else begin
      settle_a_first_reg  <= vote;
      settle_a_second_reg <= settle_a_first_reg;
    end
  end

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      settle_b_first_reg  <= 1'b0;
      settle_b_second_reg <= 1'b0;
    end else begin
      settle_b_first_reg  <= vote;
      settle_b_second_reg <= settle_b_first_reg;
    end
  end

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      settle_c_first_reg  <= 1'b0;
      settle_c_second_reg <= 1'b0;
    end else begin
      settle_c_first_reg  <= vote;
      settle_c_second_reg <= settle_c_first_reg;
    end
  end

endmodule
