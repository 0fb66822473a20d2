// Test-plan cover points of the divergence unit

module ksc_cover_divergence
  import ksc_pkg::*;
(
  input logic  clk_i,
  input logic  rst_ni,
  input logic  bra_i,
  input mask_t active_i,
  input mask_t exec_i,
  input logic  pop_i,
  input logic  pop_sync_i,
  input logic  pop_first_i,
  input logic  pop_divergence_i
);

  // Classify executed branches
  bra_divergent: cover property (@(posedge clk_i) disable iff (!rst_ni)
    bra_i && exec_i != '0 && exec_i != active_i && (exec_i & ~active_i) == '0);
  bra_uniform_taken: cover property (@(posedge clk_i) disable iff (!rst_ni)
    bra_i && active_i != '0 && exec_i == active_i);
  bra_uniform_not_taken: cover property (@(posedge clk_i) disable iff (!rst_ni)
    bra_i && active_i != '0 && exec_i == '0);

  // Remember that the running SYNC popped a divergence entry
  logic popped_divergence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_divergence_q <= 1'b0;
    end else if (pop_i) begin
      popped_divergence_q <= pop_sync_i && pop_divergence_i;
    end
  end

  // Classify the stack entries that SYNC pops
  sync_pops_divergence: cover property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i && pop_sync_i && pop_divergence_i);
  sync_pops_reconvergence: cover property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i && pop_sync_i && !pop_divergence_i);
  sync_pops_divergence_then_reconvergence: cover property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i && pop_sync_i && !pop_first_i && !pop_divergence_i && popped_divergence_q);

endmodule
