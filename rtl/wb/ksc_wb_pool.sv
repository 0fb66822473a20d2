// Writeback result pool

`include "ksc_assert.svh"

module ksc_wb_pool
  import ksc_pkg::*;
#(
    localparam int unsigned Entries = PoolEntries + ReclaimPoolEntries + DropPoolEntries,
    localparam int unsigned IdxW    = $clog2(Entries)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  pipe_rsp_t                              rsp_i,
    input  pipe_drop_t                             drop_i,
    input  rank_t                                  rank_i,
    input  logic       [NumParts-1:0]              part_flush_i,
    input  logic       [NumBanks-1:0]              wr_blocked_i,
    input  logic       [ Entries-1:0][Entries-1:0] older_i,
    input  logic                                   drain_i,
    input  logic                                   side_drain_i,
    output logic                                   alloc_valid_o,
    output logic       [    IdxW-1:0]              alloc_idx_o,
    output logic       [    IdxW-1:0]              drop_idx_o,
    output logic                                   pick_valid_o,
    output logic                                   pick_full_o,
    output logic       [ Entries-1:0]              pick_sel_o,
    output logic                                   pick_reclaim_o,
    output logic                                   pick_drop_o,
    output logic       [     PartW:0]              pick_key_o,
    output logic                                   pick_bank_o,
    output logic                                   pick_killed_o,
    output meta_t                                  pick_meta_o,
    output mask_t                                  pick_mask_o,
    output warp_data_t                             pick_data_o,
    output mask_t                                  pick_pred_o,
    output logic       [   DataW-1:0]              pick_sig_o,
    output logic                                   side_valid_o,
    output logic                                   side_drop_o,
    output meta_t                                  side_meta_o,
    output logic       [NumParts-1:0]              busy_next_o
);

  localparam logic [PartW:0] TopKey = '1;

  // Assembled result of one instruction
  typedef struct packed {
    meta_t            meta;
    mask_t            mask;
    warp_data_t       data;
    mask_t            pred;
    logic [DataW-1:0] sig;
  } entry_t;

  logic [Entries-1:0] used_q, used_d;
  logic [Entries-1:0] full_q, full_d;
  entry_t [Entries-1:0] entry_q;
  logic [IdxW-1:0] fill_idx_q;
  logic fill_open_q;

  function automatic logic [DataW-1:0] rotate_left(input logic [DataW-1:0] value,
                                                   input logic [LaneW-1:0] amount);
    return DataW'({value, value} >> (DataW - int'(amount)));
  endfunction

  // Sign the arriving half
  logic [DataW-1:0] half_reg_sig;
  logic [DataW-1:0] half_pred_sig;
  logic [DataW-1:0] half_sig;

  always_comb begin
    half_reg_sig  = '0;
    half_pred_sig = '0;
    for (int unsigned l = 0; l < HalfLanes; l++) begin
      logic [LaneW-1:0] lane;
      lane = LaneW'(l) | (rsp_i.half ? LaneW'(HalfLanes) : LaneW'(0));
      if (rsp_i.mask[l]) begin
        half_reg_sig ^= rotate_left(rsp_i.result[l], lane);
        half_pred_sig[lane] = rsp_i.pred[l];
      end
    end
    unique case (rsp_i.meta.wr_kind)
      WR_REG:  half_sig = half_reg_sig;
      WR_PRED: half_sig = half_pred_sig;
      default: half_sig = '0;
    endcase
  end

  // Mark the reclaimed kinds of entry, which follow the ordinary ones, and the drop entries last
  logic [Entries-1:0] reclaim_entry;
  logic [Entries-1:0] drop_entry;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      reclaim_entry[i] = (i >= PoolEntries);
      drop_entry[i] = (i >= PoolEntries + ReclaimPoolEntries);
    end
  end

  // Choose the lowest free entry of the arriving kind for half 0, and a free drop entry
  logic [IdxW-1:0] free_idx;
  logic free_any;
  logic [IdxW-1:0] drop_idx;
  logic drop_any;

  always_comb begin
    free_idx = '0;
    free_any = 1'b0;
    drop_idx = '0;
    drop_any = 1'b0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!used_q[i] && !drop_entry[i] && (reclaim_entry[i] == rsp_i.meta.reclaimed)) begin
        free_idx = IdxW'(i);
        free_any = 1'b1;
      end
      if (!used_q[i] && drop_entry[i]) begin
        drop_idx = IdxW'(i);
        drop_any = 1'b1;
      end
    end
  end

  assign alloc_valid_o = rsp_i.valid && !rsp_i.half;
  assign alloc_idx_o   = free_idx;
  assign drop_idx_o    = drop_idx;

  // Classify entries
  logic [Entries-1:0] killed;
  logic [Entries-1:0] needs_bank;
  logic [Entries-1:0] eligible;
  logic [Entries-1:0][PartW:0] own_key;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      killed[i] = part_flush_i[entry_q[i].meta.part];
      needs_bank[i] = !killed[i] && (entry_q[i].meta.trap == TRAP_NONE) &&
                      (entry_q[i].meta.wr_kind == WR_REG);
      eligible[i] = full_q[i] && !(needs_bank[i] && wr_blocked_i[entry_q[i].meta.dst_bank]);
      own_key[i] = rank_key(rank_i, entry_q[i].meta.part, entry_q[i].meta.reclaimed);
    end
  end

  // Pick the highest key, then the oldest, for the next cycle. The pick is registered to keep the
  // partition state and rank off the path into the write ports. An entry that drains now is left
  // out, and a held pick that its bank refuses waits while the next pick goes on.
  logic [Entries-1:0] candidate;
  logic [Entries-1:0] next_sel;
  logic [Entries-1:0] pick_sel_q;

  logic [Entries-1:0] side_sel;

  always_comb begin
    candidate = eligible;
    if (drain_i && pick_valid_o) begin
      candidate &= ~pick_sel_q;
    end
    if (side_drain_i) begin
      candidate &= ~side_sel;
    end
    next_sel = '0;
    for (int i = 0; i < Entries; i++) begin
      logic wins;
      wins = candidate[i];
      for (int j = 0; j < Entries; j++) begin
        if (j != i && candidate[j]) begin
          if ((own_key[j] > own_key[i]) || ((own_key[j] == own_key[i]) && older_i[j][i])) begin
            wins = 1'b0;
          end
        end
      end
      next_sel[i] = wins;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_sel_q <= '0;
    end else begin
      pick_sel_q <= next_sel;
    end
  end

  // Drain a killed entry of the reclaimed kinds beside the pick
  // Such an entry needs no bank. Once a pick has passed it over, it leaves in any cycle in which the
  // pool drains nothing, so the retire lane, the release and the credit it takes are idle for
  // in-budget work, and a kill never waits for ordinary entries that keep losing their banks.
  logic [Entries-1:0] full_seen_q;
  logic [Entries-1:0] side_candidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_seen_q <= '0;
    end else begin
      full_seen_q <= full_q;
    end
  end

  always_comb begin
    side_candidate = reclaim_entry & killed & full_q & full_seen_q & ~pick_sel_q;
    side_sel = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (side_candidate[i]) begin
        side_sel = '0;
        side_sel[i] = 1'b1;
      end
    end
  end

  always_comb begin
    side_valid_o = side_candidate != '0;
    side_drop_o = (side_sel & drop_entry) != '0;
    side_meta_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (side_sel[i]) begin
        side_meta_o |= entry_q[i].meta;
      end
    end
  end

  // Offer the held pick while it is still full and its bank takes writes
  assign pick_valid_o   = (pick_sel_q & eligible) != '0;
  assign pick_full_o    = (pick_sel_q & full_q) != '0;
  assign pick_sel_o     = pick_sel_q;
  assign pick_reclaim_o = (pick_sel_q & reclaim_entry) != '0;
  assign pick_drop_o    = (pick_sel_q & drop_entry) != '0;

  // Lend the pick the rank of every ordinary result waiting behind it. A pool with every
  // ordinary entry used may hide a dispatch of any partition in the staging queue, so it takes
  // the top key. A reclaim entry is lent nothing and lends nothing, so that it never moves an
  // in-budget result.
  logic [PartW:0] lent_key;
  logic [PartW:0] reclaim_key;

  always_comb begin
    lent_key = '0;
    reclaim_key = '0;
    for (int i = 0; i < Entries; i++) begin
      if (!reclaim_entry[i] && used_q[i] && (own_key[i] > lent_key)) begin
        lent_key = own_key[i];
      end
      if (reclaim_entry[i] && pick_sel_q[i]) begin
        reclaim_key = own_key[i];
      end
    end
    if ((used_q | reclaim_entry) == '1) begin
      lent_key = TopKey;
    end
    pick_key_o = pick_reclaim_o ? reclaim_key : lent_key;
  end

  // Read the picked entry through its one-hot select
  // A drop entry holds only its meta, and reads as an empty mask with a zero signature.
  entry_t picked;

  always_comb begin
    picked = '0;
    pick_bank_o = 1'b0;
    pick_killed_o = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (pick_sel_q[i]) begin
        if (drop_entry[i]) begin
          picked.meta |= entry_q[i].meta;
        end else begin
          picked |= entry_q[i];
        end
        pick_bank_o |= needs_bank[i];
        pick_killed_o |= killed[i];
      end
    end
  end

  assign pick_meta_o = picked.meta;
  assign pick_mask_o = picked.mask;
  assign pick_data_o = picked.data;
  assign pick_pred_o = picked.pred;
  assign pick_sig_o  = picked.sig;

  // Track entry state
  always_comb begin
    used_d = used_q;
    full_d = full_q;
    if (drain_i && pick_valid_o) begin
      used_d &= ~pick_sel_q;
      full_d &= ~pick_sel_q;
    end
    if (side_drain_i) begin
      used_d &= ~side_sel;
      full_d &= ~side_sel;
    end
    if (rsp_i.valid && !rsp_i.half) begin
      used_d[free_idx] = 1'b1;
    end
    if (rsp_i.valid && rsp_i.half) begin
      full_d[fill_idx_q] = 1'b1;
    end
    if (drop_i.valid) begin
      used_d[drop_idx] = 1'b1;
      full_d[drop_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      full_q <= '0;
      fill_idx_q <= '0;
      fill_open_q <= 1'b0;
    end else begin
      used_q <= used_d;
      full_q <= full_d;
      if (rsp_i.valid) begin
        fill_open_q <= !rsp_i.half;
        if (!rsp_i.half) begin
          fill_idx_q <= free_idx;
        end
      end
    end
  end

  // Read the signature of the entry being filled
  logic [DataW-1:0] fill_sig;

  always_comb begin
    fill_sig = '0;
    for (int i = 0; i < Entries; i++) begin
      if (fill_idx_q == IdxW'(i)) begin
        fill_sig = entry_q[i].sig;
      end
    end
  end

  // Store each half in its lanes, and the meta of a drop
  always_ff @(posedge clk_i) begin
    if (drop_i.valid) begin
      entry_q[drop_idx].meta <= drop_i.meta;
    end
    if (rsp_i.valid && !rsp_i.half) begin
      entry_q[free_idx].meta <= rsp_i.meta;
      entry_q[free_idx].mask[HalfLanes-1:0] <= rsp_i.mask;
      entry_q[free_idx].data[HalfLanes-1:0] <= rsp_i.result;
      entry_q[free_idx].pred[HalfLanes-1:0] <= rsp_i.pred;
      entry_q[free_idx].sig <= half_sig;
    end
    if (rsp_i.valid && rsp_i.half) begin
      entry_q[fill_idx_q].mask[WarpSize-1:HalfLanes] <= rsp_i.mask;
      entry_q[fill_idx_q].data[WarpSize-1:HalfLanes] <= rsp_i.result;
      entry_q[fill_idx_q].pred[WarpSize-1:HalfLanes] <= rsp_i.pred;
      entry_q[fill_idx_q].sig <= fill_sig ^ half_sig;
    end
  end

  // Report the partitions with results in the pool in the next cycle
  always_comb begin
    busy_next_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (used_d[i]) begin
        if (drop_i.valid && (drop_idx == IdxW'(i))) begin
          busy_next_o[drop_i.meta.part] = 1'b1;
        end else if (alloc_valid_o && (free_idx == IdxW'(i))) begin
          busy_next_o[rsp_i.meta.part] = 1'b1;
        end else begin
          busy_next_o[entry_q[i].meta.part] = 1'b1;
        end
      end
    end
  end

  `KSC_ASSERT_IF(AllocHasRoom, rsp_i.valid && !rsp_i.half, free_any)
  `KSC_ASSERT_IF(SideDrainOnlyIdle, side_drain_i, side_valid_o && !(drain_i && pick_valid_o))
  `KSC_ASSERT_IF(SideDrainNotPick, side_drain_i, (side_sel & pick_sel_q) == '0)
  `KSC_COVER(SideDrain_C, side_drain_i)
  `KSC_ASSERT_IF(DropHasRoom, drop_i.valid, drop_any)
  `KSC_ASSERT_IF(HalfZeroNotInDrop, rsp_i.valid && !rsp_i.half, !drop_entry[free_idx])
  `KSC_ASSERT_IF(
      DropIsReclaimedTrap, drop_i.valid,
      drop_i.meta.reclaimed && ((drop_i.meta.trap == TRAP_KILLED) || (drop_i.meta.trap == TRAP_FAULT)))
  `KSC_ASSERT_IF(DropPickNeedsNoBank, pick_drop_o, !pick_bank_o)
  `KSC_ASSERT_IF(ReclaimPickKeepsOwnKey, pick_reclaim_o, !pick_key_o[PartW])
  `KSC_ASSERT_IF(OrdinaryPickInBudget, pick_sel_q != '0 && !pick_reclaim_o, pick_key_o[PartW])
  `KSC_ASSERT_IF(HalfZeroFirst, rsp_i.valid && !rsp_i.half, !fill_open_q)
  `KSC_ASSERT_IF(HalfOneFollows, rsp_i.valid && rsp_i.half, fill_open_q)
  `KSC_ASSERT_IF(HalfOneSameInst, rsp_i.valid && rsp_i.half, rsp_i.meta == entry_q[fill_idx_q].meta)
  `KSC_ASSERT(HalfOneNextCycle, fill_open_q |-> rsp_i.valid && rsp_i.half)
  `KSC_ASSERT(FullIsUsed, (full_q & ~used_q) == '0)
  `KSC_ASSERT_IF(DrainPicked, drain_i, pick_valid_o)
  `KSC_ASSERT(PickOneHot, $onehot0(pick_sel_q))

  // Check that each kind of entry holds only its own kind of result
  for (genvar i = 0; i < Entries; i++) begin : g_check
    `KSC_ASSERT_IF(EntryKindMatches, used_q[i], entry_q[i].meta.reclaimed == reclaim_entry[i])
  end

endmodule
