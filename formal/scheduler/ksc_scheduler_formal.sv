// Scheduler budget proof

module ksc_scheduler_formal
  import ksc_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input part_cfg_t  [ NumParts-1:0] part_cfg_i,
    input slot_info_t [ NumSlots-1:0] slot_info_i,
    input warp_init_t                 warp_init_i,
    input logic       [ NumSlots-1:0] warp_ready_i,
    input logic       [ NumSlots-1:0] head_valid_i,
    input dec_t       [ NumSlots-1:0] head_i,
    input logic       [ NumSlots-1:0] hazard_free_i,
    input logic       [ NumSlots-1:0] trk_avail_i,
    input logic       [ NumParts-1:0][MemCreditW-1:0] mem_credit_i,
    input logic       [    NumCu-1:0] cu_busy_i,
    input part_t      [    NumCu-1:0] cu_part_i,
    input logic                       cu_reclaim_busy_i,
    input ctrl_done_t                 ctrl_done_i,
    input mask_t      [ NumSlots-1:0] active_mask_i,
    input retire_t    [NumRetire-1:0] retire_i
);

  issue_t issue;
  rank_t rank;
  logic [NumSlots-1:0][NumSlots-1:0] age_older;
  logic [NumParts-1:0] starve_wd, progress_wd;
  logic [NumParts-1:0][BudgetW-1:0] issued, reclaimed;

  ksc_scheduler u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .part_cfg_i   (part_cfg_i),
      .slot_info_i  (slot_info_i),
      .warp_init_i  (warp_init_i),
      .warp_ready_i (warp_ready_i),
      .head_valid_i (head_valid_i),
      .head_i       (head_i),
      .hazard_free_i(hazard_free_i),
      .trk_avail_i  (trk_avail_i),
      .mem_credit_i (mem_credit_i),
      .cu_busy_i    (cu_busy_i),
      .cu_part_i    (cu_part_i),
      .cu_reclaim_busy_i(cu_reclaim_busy_i),
      .ctrl_done_i  (ctrl_done_i),
      .active_mask_i(active_mask_i),
      .retire_i     (retire_i),
      .issue_o      (issue),
      .rank_o       (rank),
      .age_older_o  (age_older),
      .starve_wd_o  (starve_wd),
      .progress_wd_o(progress_wd),
      .issued_o     (issued),
      .reclaimed_o  (reclaimed)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Keep each head as fetch does: a valid head stays valid and unchanged until the warp issues,
  // its control instruction resolves or a new warp is launched in its slot
  logic [NumSlots-1:0] head_valid_q;
  dec_t [NumSlots-1:0] head_q;
  logic [NumSlots-1:0] head_moves_q;
  logic reclaim_busy_q;
  logic reclaim_issue_q;

  always_ff @(posedge clk_i) begin
    reclaim_busy_q <= cu_reclaim_busy_i;
    reclaim_issue_q <= issue.valid && issue.reclaimed;
    head_valid_q <= head_valid_i;
    head_q <= head_i;
    for (int w = 0; w < NumSlots; w++) begin
      head_moves_q[w] <= (issue.valid && (issue.slot == slot_t'(w))) ||
                         (ctrl_done_i.valid && (ctrl_done_i.slot == slot_t'(w))) ||
                         (warp_init_i.valid && (warp_init_i.slot == slot_t'(w)));
    end
  end

  always_comb begin
    if (!init_q) begin
      for (int w = 0; w < NumSlots; w++) begin
        if (head_valid_q[w] && !head_moves_q[w]) begin
          assume (head_valid_i[w] && (head_i[w].pipe == head_q[w].pipe));
        end
        if (ctrl_done_i.valid && (ctrl_done_i.slot == slot_t'(w))) begin
          assume (u_sched.ctrl_pending_q[w]);
        end
        if (warp_init_i.valid && (warp_init_i.slot == slot_t'(w))) begin
          assume (!warp_ready_i[w]);
        end
      end
      // Retire only what the pipe holds of in-budget work
      if (retire_i[RetireInt].valid && !retire_i[RetireInt].reclaimed) begin
        assume (u_sched.int_base != '0);
      end
      if (retire_i[RetireFma].valid && !retire_i[RetireFma].reclaimed) begin
        assume (u_sched.fma_base != '0);
      end
      // Raise the reclaim unit's busy flag as the collector does, only in the cycle after a
      // reclaimed issue reaches it
      if (cu_reclaim_busy_i && !reclaim_busy_q) begin
        assume (reclaim_issue_q);
      end
    end
  end

endmodule
