// Held load writes of one bank

`include "ksc_assert.svh"

module ksc_wb_load_queue
  import ksc_pkg::*;
#(
    parameter  int unsigned Bank     = 0,
    localparam int unsigned SlotIdxW = $clog2(LdWrSlots)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   take_i,
    input  logic                   reclaim_take_i,
    input  ld_wr_t                 ld_wr_i,
    input  logic                   leave_i,
    input  logic                   reclaim_leave_i,
    output logic   [ SlotIdxW-1:0] tail_idx_o,
    output logic   [ SlotIdxW-1:0] head_idx_o,
    output ld_wr_t                 head_o,
    output ld_wr_t                 reclaim_o,
    output logic   [LdWrSlotW-1:0] count_o,
    output logic   [ NumParts-1:0] busy_next_o
);

  ld_wr_t [LdWrSlots-1:0] place_q;
  logic [LdWrSlots-1:0] held_q, held_d;
  logic [SlotIdxW-1:0] head_q, head_d;
  logic [SlotIdxW-1:0] tail_q, tail_d;

  function automatic logic [SlotIdxW-1:0] next_idx(input logic [SlotIdxW-1:0] idx);
    return (idx == SlotIdxW'(LdWrSlots - 1)) ? '0 : idx + 1'b1;
  endfunction

  // Advance the head on a write or drop and the tail on an arrival
  always_comb begin
    held_d = held_q;
    head_d = head_q;
    tail_d = tail_q;
    if (leave_i) begin
      held_d[head_q] = 1'b0;
      head_d = next_idx(head_q);
    end
    if (take_i) begin
      held_d[tail_q] = 1'b1;
      tail_d = next_idx(tail_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      held_q <= held_d;
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // Store the arriving write. A place is read only while held, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      place_q[tail_q] <= ld_wr_i;
    end
  end

  // Present the oldest held write
  always_comb begin
    head_o       = place_q[head_q];
    head_o.valid = held_q[head_q];
    head_o.bank  = BankW'(Bank);
  end

  assign tail_idx_o = tail_q;
  assign head_idx_o = head_q;

  // Hold one write of a reclaimed load apart from the ordinary places
  ld_wr_t reclaim_place_q;
  logic reclaim_held_q, reclaim_held_d;

  assign reclaim_held_d = (reclaim_held_q && !reclaim_leave_i) || reclaim_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reclaim_held_q <= 1'b0;
    end else begin
      reclaim_held_q <= reclaim_held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reclaim_take_i) begin
      reclaim_place_q <= ld_wr_i;
    end
  end

  always_comb begin
    reclaim_o       = reclaim_place_q;
    reclaim_o.valid = reclaim_held_q;
    reclaim_o.bank  = BankW'(Bank);
  end

  // Count held writes
  always_comb begin
    count_o = '0;
    for (int s = 0; s < LdWrSlots; s++) begin
      count_o += LdWrSlotW'(held_q[s]);
    end
  end

  // Report the owners held in the next cycle
  always_comb begin
    busy_next_o = '0;
    for (int s = 0; s < LdWrSlots; s++) begin
      if (held_d[s]) begin
        busy_next_o[(take_i&&(tail_q==SlotIdxW'(s)))?ld_wr_i.owner : place_q[s].owner] = 1'b1;
      end
    end
    if (reclaim_held_d) begin
      busy_next_o[reclaim_take_i?ld_wr_i.owner : reclaim_place_q.owner] = 1'b1;
    end
  end

  `KSC_ASSERT_IF(TakeHasRoom, take_i, !held_q[tail_q])
  `KSC_ASSERT_IF(LeaveOnlyHeld, leave_i, held_q[head_q])
  `KSC_ASSERT(CountWithinSlots, count_o <= LdWrSlotW'(LdWrSlots))
  `KSC_ASSERT(HeadHeldFirst, (held_q == '0) || held_q[head_q])
  `KSC_ASSERT(OneTakePerCycle, !(take_i && reclaim_take_i))
  `KSC_ASSERT_IF(TakeOrdinaryOnly, take_i, !ld_wr_i.own_reclaimed)
  `KSC_ASSERT_IF(ReclaimTakeHasRoom, reclaim_take_i, !reclaim_held_q)
  `KSC_ASSERT_IF(ReclaimTakeOwnReclaimed, reclaim_take_i, ld_wr_i.own_reclaimed)
  `KSC_ASSERT_IF(ReclaimLeaveOnlyHeld, reclaim_leave_i, reclaim_held_q)

endmodule
