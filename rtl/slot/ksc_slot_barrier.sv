// CTA barrier table

module ksc_slot_barrier
  import ksc_pkg::*;
#(
    localparam int unsigned NumEntries = NumParts * NumCtas,
    localparam int unsigned EntryW = PartW + CtaW
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic        [NumParts-1:0]                part_live_i,
    input  logic        [NumSlots-1:0]                slot_live_i,
    input  logic        [NumSlots-1:0][   EntryW-1:0] slot_key_i,
    input  logic        [NumSlots-1:0]                slot_finished_i,
    input  logic        [NumSlots-1:0]                store_pending_i,
    input  bar_arrive_t                               bar_arrive_i,
    input  logic        [NumParts-1:0]                claim_valid_i,
    input  slot_t       [NumParts-1:0]                claim_slot_i,
    input  logic        [NumParts-1:0][     CtaW-1:0] claim_cta_i,
    input  logic        [NumParts-1:0][CtaWarpsW-1:0] claim_warps_i,
    input  logic                                      free_valid_i,
    input  slot_t                                     free_slot_i,
    output logic        [NumParts-1:0][  NumCtas-1:0] cta_active_o,
    output logic        [NumSlots-1:0]                bar_release_o
);

  `include "ksc_assert.svh"

  localparam int unsigned SumW = CtaWarpsW + 1;

  logic [NumSlots-1:0] wait_q, wait_d;
  logic [NumSlots-1:0] release_q, release_d;
  logic [NumEntries-1:0] active_q, active_d;
  logic [NumEntries-1:0][CtaWarpsW-1:0] warps_q, warps_d;
  logic [NumEntries-1:0][CtaWarpsW-1:0] freed_q, freed_d;

  // Take store_pending_i into the counts one cycle late
  logic [NumSlots-1:0] store_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_pending_q <= '0;
    end else begin
      store_pending_q <= store_pending_i;
    end
  end

  // Warps that count toward their barrier. A waiting warp counts once its stores have been done
  // for this cycle and the one before. The sums see only the registered flag, and a store pending
  // in this cycle holds the whole entry instead, which keeps the late input out of the adders.
  logic [NumSlots-1:0] arrived;
  logic [NumSlots-1:0] arrived_early;
  logic [NumSlots-1:0] counted;
  logic [NumSlots-1:0] store_late;

  assign arrived = wait_q & ~store_pending_i & slot_live_i;
  assign arrived_early = wait_q & ~store_pending_q & slot_live_i;
  assign counted = (arrived_early | slot_finished_i) & slot_live_i;
  assign store_late = wait_q & store_pending_i & slot_live_i & ~slot_finished_i;

  // Arrived and finished warps per entry
  logic [NumEntries-1:0][SumW-1:0] entry_sum;
  logic [NumEntries-1:0] entry_waits;
  logic [NumEntries-1:0] entry_held;
  logic [NumEntries-1:0] entry_open;

  // Compare the count of resident warps with what the freed ones leave to count
  logic [NumEntries-1:0][SumW-1:0] entry_need;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      entry_need[e]  = (freed_q[e] >= warps_q[e]) ? '0 : SumW'(warps_q[e] - freed_q[e]);
      entry_sum[e]   = '0;
      entry_waits[e] = 1'b0;
      entry_held[e]  = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_key_i[s] == EntryW'(e)) begin
          entry_sum[e] += SumW'(counted[s]);
          entry_waits[e] |= arrived_early[s];
          entry_held[e] |= store_late[s];
        end
      end
      entry_open[e] = active_q[e] && entry_waits[e] && !entry_held[e] &&
                      (entry_sum[e] >= entry_need[e]);
    end
  end

  // Arrive and release warps
  always_comb begin
    wait_d = wait_q;
    release_d = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (arrived[s] && entry_open[slot_key_i[s]]) begin
        wait_d[s] = 1'b0;
        release_d[s] = 1'b1;
      end
    end
    if (bar_arrive_i.valid) begin
      wait_d[bar_arrive_i.slot] = 1'b1;
    end
    for (int p = 0; p < NumParts; p++) begin
      if (claim_valid_i[p]) begin
        wait_d[claim_slot_i[p]] = 1'b0;
      end
    end
    if (free_valid_i) begin
      wait_d[free_slot_i] = 1'b0;
    end
  end

  // Open, count and retire entries
  logic [EntryW-1:0] free_entry;
  logic [NumEntries-1:0] entry_ends;

  assign free_entry = slot_key_i[free_slot_i];

  always_comb begin
    active_d = active_q;
    warps_d = warps_q;
    freed_d = freed_q;
    entry_ends = '0;

    // Count a warp whose completion was accepted
    if (free_valid_i) begin
      freed_d[free_entry] = freed_q[free_entry] + 1'b1;
      if (freed_d[free_entry] >= warps_q[free_entry]) begin
        active_d[free_entry]   = 1'b0;
        entry_ends[free_entry] = active_q[free_entry];
      end
    end

    // Open an entry at the first warp of a CTA
    for (int p = 0; p < NumParts; p++) begin
      if (claim_valid_i[p] &&
          (!active_q[{PartW'(p), claim_cta_i[p]}] || entry_ends[{PartW'(p), claim_cta_i[p]}])) begin
        active_d[{PartW'(p), claim_cta_i[p]}] = 1'b1;
        warps_d[{PartW'(p), claim_cta_i[p]}]  = claim_warps_i[p];
        freed_d[{PartW'(p), claim_cta_i[p]}]  = '0;
      end
    end

    // Drop the entries of a stopped partition
    for (int e = 0; e < NumEntries; e++) begin
      if (!part_live_i[e/NumCtas]) begin
        active_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      release_q <= '0;
      active_q <= '0;
      warps_q <= '0;
      freed_q <= '0;
    end else begin
      wait_q <= wait_d;
      release_q <= release_d;
      active_q <= active_d;
      warps_q <= warps_d;
      freed_q <= freed_d;
    end
  end

  assign cta_active_o  = active_q;
  assign bar_release_o = release_q;

  // Checks
  `KSC_ASSERT(ArriveFromLiveWarp, bar_arrive_i.valid |-> slot_live_i[bar_arrive_i.slot])
  `KSC_ASSERT(ArriveOnce, bar_arrive_i.valid |-> !wait_q[bar_arrive_i.slot])
  `KSC_ASSERT(ReleaseOnlyWaiting, (release_d & ~wait_q) == '0)

endmodule
