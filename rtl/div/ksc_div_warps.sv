// Divergence per-warp state

module ksc_div_warps
  import ksc_pkg::*;
#(
    parameter  int unsigned Depth     = StackDepth,
    localparam int unsigned EntryIdxW = $clog2(Depth)
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // The PC of warp_init is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  warp_init_t                                   warp_init_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  div_update_t                                  update_i,
  input  logic                                         push_valid_i,
  input  slot_t                                        push_slot_i,
  input  logic         [EntryIdxW-1:0]                 push_entry_i,
  input  bar_arrive_t                                  bar_arrive_i,
  input  logic         [ NumSlots-1:0]                 bar_release_i,
  input  logic                                         bar_take_i,
  input  slot_t                                        bar_take_slot_i,
  input  mask_inject_t                                 mask_inject_i,
  input  logic         [ NumParts-1:0]                 part_flush_i,
  input  fault_evt_t                                   exec_fault_i,
  input  logic                                         stack_bad_i,
  input  slot_t                                        stack_bad_slot_i,
  output mask_t        [ NumSlots-1:0]                 active_o,
  output mask_t        [ NumSlots-1:0]                 launch_o,
  output mask_t        [ NumSlots-1:0]                 exited_o,
  output logic         [ NumSlots-1:0][ StackPtrW-1:0] depth_o,
  output logic         [ NumSlots-1:0][     Depth-1:0] flip_o,
  output logic         [ NumSlots-1:0]                 bar_done_o,
  output logic         [ NumSlots-1:0]                 exited_all_o,
  output fault_evt_t                                   exec_fault_o,
  output fault_evt_t   [ NumParts-1:0]                 fault_o
);

  `include "ksc_assert.svh"

  // Masks, each with its parity bit
  mask_t [NumSlots-1:0] active_q, active_d;
  mask_t [NumSlots-1:0] launch_q, launch_d;
  mask_t [NumSlots-1:0] exited_q, exited_d;
  logic [NumSlots-1:0] active_par_q, active_par_d;
  logic [NumSlots-1:0] launch_par_q, launch_par_d;
  logic [NumSlots-1:0] exited_par_q, exited_par_d;
  logic [NumSlots-1:0][StackPtrW-1:0] depth_q, depth_d;
  part_t [NumSlots-1:0] part_q, part_d;
  logic [NumSlots-1:0] launched_q, launched_d;
  logic [NumSlots-1:0] reported_q;
  logic [NumSlots-1:0] bar_wait_q, bar_wait_d;
  logic [NumSlots-1:0] bar_done_q, bar_done_d;
  logic [NumSlots-1:0][Depth-1:0] flip_q, flip_d;
  logic [NumSlots-1:0] exited_all_q;
  fault_evt_t exec_fault_q;
  fault_evt_t [NumParts-1:0] fault_q, fault_d;

  always_comb begin
    active_d = active_q;
    launch_d = launch_q;
    exited_d = exited_q;
    active_par_d = active_par_q;
    launch_par_d = launch_par_q;
    exited_par_d = exited_par_q;
    depth_d = depth_q;
    part_d = part_q;
    launched_d = launched_q;
    flip_d = flip_q;
    bar_wait_d = bar_wait_q;
    bar_done_d = bar_done_q;

    // Turn barrier releases and flushed waiters into pending completions
    for (int s = 0; s < NumSlots; s++) begin
      if (bar_wait_q[s] && (bar_release_i[s] || part_flush_i[part_q[s]])) begin
        bar_wait_d[s] = 1'b0;
        bar_done_d[s] = 1'b1;
      end
    end
    if (bar_take_i) begin
      bar_done_d[bar_take_slot_i] = 1'b0;
    end
    if (bar_arrive_i.valid) begin
      bar_wait_d[bar_arrive_i.slot] = 1'b1;
    end

    // Apply the result of a control instruction
    if (update_i.valid) begin
      active_d[update_i.slot] = update_i.active;
      active_par_d[update_i.slot] = ^update_i.active;
      exited_d[update_i.slot] = update_i.exited;
      exited_par_d[update_i.slot] = ^update_i.exited;
      depth_d[update_i.slot] = update_i.depth;
    end

    // Clear the injected flip of a stack entry that a push rewrites
    if (push_valid_i) begin
      flip_d[push_slot_i][push_entry_i] = 1'b0;
    end

    // Start a launched warp
    if (warp_init_i.valid) begin
      active_d[warp_init_i.slot] = warp_init_i.mask;
      launch_d[warp_init_i.slot] = warp_init_i.mask;
      exited_d[warp_init_i.slot] = '0;
      active_par_d[warp_init_i.slot] = ^warp_init_i.mask;
      launch_par_d[warp_init_i.slot] = ^warp_init_i.mask;
      exited_par_d[warp_init_i.slot] = 1'b0;
      depth_d[warp_init_i.slot] = '0;
      part_d[warp_init_i.slot] = warp_init_i.part;
      launched_d[warp_init_i.slot] = 1'b1;
      flip_d[warp_init_i.slot] = '0;
      bar_wait_d[warp_init_i.slot] = 1'b0;
      bar_done_d[warp_init_i.slot] = 1'b0;
    end

    // Flip a stored parity bit on request, after every other update
    for (int s = 0; s < NumSlots; s++) begin
      if (mask_inject_i.valid && mask_inject_i.slot == slot_t'(s) && launched_q[s]) begin
        if (mask_inject_i.on_stack) begin
          for (int e = 0; e < Depth; e++) begin
            if (mask_inject_i.entry == EntryIdxW'(e)) begin
              flip_d[s][e] = !flip_d[s][e];
            end
          end
        end else begin
          active_par_d[s] = !active_par_d[s];
        end
      end
    end
  end

  // Compare the exited mask without the launch, which arrives late and only clears it. The
  // update's valid comes late from the stack read and the flush check, so both compares are
  // formed ahead of it and the valid only picks one.
  logic [NumSlots-1:0] exited_same;
  logic update_same;
  logic [NumSlots-1:0] update_hit;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      exited_same[s] = (exited_q[s] == launch_q[s]);
      update_hit[s]  = update_i.valid && (update_i.slot == slot_t'(s));
    end
    update_same = (update_i.exited == launch_q[update_i.slot]);
  end

  // Find warps with a new mask parity error
  logic [NumSlots-1:0] parity_bad;
  logic [NumSlots-1:0] report_now;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      parity_bad[s] = launched_q[s] && !reported_q[s] &&
                      (((^active_q[s]) != active_par_q[s]) ||
                       ((^launch_q[s]) != launch_par_q[s]) ||
                       ((^exited_q[s]) != exited_par_q[s]));
    end
  end

  // Find the partition of a bad stack entry from an injection read-back
  logic [NumParts-1:0] stack_bad_part;

  always_comb begin
    stack_bad_part = '0;
    if (stack_bad_i) begin
      stack_bad_part[part_q[stack_bad_slot_i]] = 1'b1;
    end
  end

  // Split the new parity errors by partition and pick the lowest warp of each
  logic [NumParts-1:0][NumSlots-1:0] parity_part;
  logic [NumParts-1:0][NumSlots-1:0] parity_pick;

  always_comb begin
    parity_pick = '0;
    for (int p = 0; p < NumParts; p++) begin
      for (int s = 0; s < NumSlots; s++) begin
        parity_part[p][s] = parity_bad[s] && (part_q[s] == part_t'(p));
      end
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (parity_part[p][s]) begin
          parity_pick[p] = '0;
          parity_pick[p][s] = 1'b1;
        end
      end
    end
  end

  // Give every partition a report lane of its own, so a burst of errors in other partitions
  // never delays its first report. A lane sends a bad stack entry first, else its lowest warp
  // with a new parity error.
  always_comb begin
    fault_d = '0;
    report_now = '0;
    for (int p = 0; p < NumParts; p++) begin
      if (stack_bad_part[p] || (parity_part[p] != '0)) begin
        fault_d[p] = '{valid: 1'b1, part: part_t'(p), unowned: 1'b0, fault: FAULT_MASK_PARITY};
      end
      if (!stack_bad_part[p]) begin
        report_now = report_now | parity_pick[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      launch_q <= '0;
      exited_q <= '0;
      active_par_q <= '0;
      launch_par_q <= '0;
      exited_par_q <= '0;
      depth_q <= '0;
      part_q <= '0;
      launched_q <= '0;
      reported_q <= '0;
      bar_wait_q <= '0;
      bar_done_q <= '0;
      flip_q <= '0;
      exited_all_q <= '0;
      exec_fault_q <= '0;
      fault_q <= '0;
    end else begin
      active_q <= active_d;
      launch_q <= launch_d;
      exited_q <= exited_d;
      active_par_q <= active_par_d;
      launch_par_q <= launch_par_d;
      exited_par_q <= exited_par_d;
      depth_q <= depth_d;
      part_q <= part_d;
      launched_q <= launched_d;
      for (int s = 0; s < NumSlots; s++) begin
        if (warp_init_i.valid && warp_init_i.slot == slot_t'(s)) begin
          reported_q[s] <= 1'b0;
        end else if (report_now[s]) begin
          reported_q[s] <= 1'b1;
        end
      end
      bar_wait_q <= bar_wait_d;
      bar_done_q <= bar_done_d;
      flip_q <= flip_d;
      for (int s = 0; s < NumSlots; s++) begin
        if (warp_init_i.valid && warp_init_i.slot == slot_t'(s)) begin
          exited_all_q[s] <= (warp_init_i.mask == '0);
        end else begin
          exited_all_q[s] <= launched_q[s] && (update_hit[s] ? update_same : exited_same[s]);
        end
      end
      exec_fault_q <= exec_fault_i;
      fault_q <= fault_d;
    end
  end

  assign active_o = active_q;
  assign launch_o = launch_q;
  assign exited_o = exited_q;
  assign depth_o = depth_q;
  assign flip_o = flip_q;
  assign bar_done_o = bar_done_q;
  assign exited_all_o = exited_all_q;
  assign exec_fault_o = exec_fault_q;
  assign fault_o = fault_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_check
    `KSC_ASSERT(DepthInRange, depth_q[s] <= StackPtrW'(Depth))
    `KSC_ASSERT(ActiveWithinLaunch, (active_q[s] & ~launch_q[s]) == '0)
    `KSC_ASSERT(ActiveNotExited, (active_q[s] & exited_q[s]) == '0)
    `KSC_ASSERT(WaitOrDone, !(bar_wait_q[s] && bar_done_q[s]))
  end
  `KSC_ASSERT_IF(TakeOnlyDone, bar_take_i, bar_done_q[bar_take_slot_i])

  // Check every lane carries its own partition and reports in the cycle after a new error
  for (genvar p = 0; p < NumParts; p++) begin : g_lane_check
    `KSC_ASSERT_IF(LaneOwnPartition, fault_q[p].valid, fault_q[p].part == part_t'(p))
    `KSC_ASSERT(LaneReportsAtOnce,
                stack_bad_part[p] || (parity_part[p] != '0) |=> fault_q[p].valid)
  end

endmodule
