// Memory tracker and retire

`include "ksc_assert.svh"

module ksc_mem_tracker
  import ksc_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  slot_info_t  [NumSlots-1:0]            slot_info_i,
    // The active mask of an issue is not needed here, because the execution mask arrives
    // with the operands.
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                                issue_i,
    input  mem_in_t                               mem_in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumParts-1:0]            part_flush_i,
    output logic        [    TrkW-1:0]            mem_in_entry_o,
    input  logic                                  done_valid_i,
    input  slot_t                                 done_slot_i,
    input  logic        [    TrkW-1:0]            done_entry_i,
    input  trap_cause_e                           done_cause_i,
    input  logic                                  line_valid_i,
    input  slot_t                                 line_slot_i,
    input  logic        [    TrkW-1:0]            line_entry_i,
    input  logic                                  line_last_i,
    input  logic                                  rsp_done_valid_i,
    input  slot_t                                 rsp_done_slot_i,
    input  logic        [    TrkW-1:0]            rsp_done_entry_i,
    input  logic                                  rsp_done_err_i,
    input  logic        [2*NumBanks-1:0]            ld_done_valid_i,
    input  slot_t       [2*NumBanks-1:0]            ld_done_slot_i,
    input  logic        [2*NumBanks-1:0][ TrkW-1:0] ld_done_entry_i,
    input  logic        [2*NumBanks-1:0][DataW-1:0] ld_done_sig_i,
    output retire_t                               retire_o,
    output sb_clr_t                               sb_clr_o,
    output logic        [NumSlots-1:0]            trk_avail_o,
    output logic        [NumSlots-1:0]            store_pending_o,
    input  logic        [NumParts-1:0]            queue_busy_i,
    input  logic        [NumParts-1:0]            coal_busy_i,
    input  logic        [NumParts-1:0]            table_busy_i,
    input  logic        [NumParts-1:0]            ldbuf_busy_i,
    input  logic        [NumParts-1:0]            peer_busy_i,
    output logic        [NumParts-1:0]            part_busy_o
);

  import ksc_isa_pkg::*;

  localparam int unsigned NumTrk = NumSlots * TrkPerWarp;
  localparam int unsigned TrkIdW = SlotW + TrkW;
  localparam int unsigned LineCountW = $clog2(WarpSize + 1);
  localparam int unsigned PendCountW = $clog2(TrkPerWarp + 1);
  localparam int unsigned LdDonePorts = 2 * NumBanks;

  // Tracker entries, indexed by {slot, entry}
  logic [NumTrk-1:0] trk_valid_q, trk_valid_d;
  logic [NumTrk-1:0] trk_coal_done_q, trk_coal_done_d;
  logic [NumTrk-1:0] trk_err_q, trk_err_d;
  logic [NumTrk-1:0] trk_in_q, trk_in_d;
  logic [NumTrk-1:0][LineCountW-1:0] trk_count_q, trk_count_d;
  logic [NumTrk-1:0][DataW-1:0] trk_sig_q, trk_sig_d;
  trap_cause_e [NumTrk-1:0] trk_cause_q, trk_cause_d;
  logic [NumTrk-1:0] trk_store_q;
  part_t [NumTrk-1:0] trk_part_q;
  logic [NumTrk-1:0][SeqW-1:0] trk_seq_q;
  logic [NumTrk-1:0][PcW-1:0] trk_pc_q;
  logic [NumTrk-1:0] trk_reclaimed_q;
  win_t [NumTrk-1:0] trk_win_q;
  wr_kind_e [NumTrk-1:0] trk_wr_kind_q;
  logic [NumTrk-1:0][RegIdxW-1:0] trk_rd_q;

  // Entries waiting for their operands, oldest first
  logic [NumSlots-1:0][TrkPerWarp-1:0][TrkW-1:0] pend_q, pend_d;
  logic [NumSlots-1:0][PendCountW-1:0] pend_count_q, pend_count_d;

  // Allocate the lowest free entry of the issuing warp
  logic alloc;
  logic alloc_store;
  logic [TrkW-1:0] alloc_entry;
  logic alloc_any;

  assign alloc = issue_i.valid && (issue_i.inst.pipe == PIPE_MEM);
  assign alloc_store = (issue_i.inst.opcode == OP_STG) || (issue_i.inst.opcode == OP_STS);

  // Find the lowest free entry of every warp from the registers alone, so that the late issue only
  // selects a warp and marks one entry
  logic [NumSlots-1:0][TrkW-1:0] free_entry;
  logic [NumSlots-1:0] free_any;
  logic [NumTrk-1:0] free_first;
  logic [NumTrk-1:0] alloc_hit;

  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      free_entry[w] = '0;
      free_any[w]   = 1'b0;
      for (int e = 0; e < TrkPerWarp; e++) begin
        free_first[w*TrkPerWarp+e] = !trk_valid_q[w*TrkPerWarp+e] && !free_any[w];
        if (free_first[w*TrkPerWarp+e]) begin
          free_entry[w] = TrkW'(e);
        end
        free_any[w] = free_any[w] || !trk_valid_q[w*TrkPerWarp+e];
      end
    end
    for (int i = 0; i < NumTrk; i++) begin
      alloc_hit[i] = alloc && (issue_i.slot == SlotW'(i / TrkPerWarp)) && free_first[i];
    end
  end

  assign alloc_entry = free_entry[issue_i.slot];
  assign alloc_any   = free_any[issue_i.slot];

  // Match operands to the oldest waiting entry of the warp. The collector hands every memory
  // instruction over once, flushed or not, so the entries of a flushed partition are matched too.
  logic in_valid;

  assign in_valid = mem_in_i.valid;
  assign mem_in_entry_o = pend_q[mem_in_i.meta.slot][0];

  // Note a fault when the operands arrive. A flush can drop the instruction from its queue or
  // context before the coalescer reports the cause, and the entry must still retire as the fault.
  logic in_fault;
  logic [TrkIdW-1:0] in_id;

  assign in_fault = in_valid && (mem_in_i.meta.trap == TRAP_FAULT);
  assign in_id = {mem_in_i.meta.slot, mem_in_entry_o};

  // Pop and push each warp's queue on its own, so the hand-off decides only the last mux
  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      logic pop;
      logic push;
      logic [PendCountW-1:0] kept;
      pop = in_valid && (mem_in_i.meta.slot == SlotW'(w));
      push = alloc && (issue_i.slot == SlotW'(w));
      pend_d[w] = pend_q[w];
      if (pop) begin
        for (int i = 0; i < TrkPerWarp - 1; i++) begin
          pend_d[w][i] = pend_q[w][i+1];
        end
      end
      kept = pend_count_q[w] - PendCountW'(pop);
      if (push) begin
        pend_d[w][kept[TrkW-1:0]] = alloc_entry;
      end
      pend_count_d[w] = kept + PendCountW'(push);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      pend_count_q <= '0;
    end else begin
      pend_q <= pend_d;
      pend_count_q <= pend_count_d;
    end
  end

  // Note finished and killed entries a cycle ahead of the pick. An entry picked in the cycle
  // before is masked by its cleared valid bit, and an entry that finished before a flush may
  // still retire normally in the first cycle of the flush. A flushed entry is killed only once its
  // operands have arrived, because they can still bring the fault that it must retire with.
  logic [NumTrk-1:0] finished_q;
  logic [NumTrk-1:0] killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
      killed_q   <= '0;
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        killed_q[i] <= trk_valid_q[i] && trk_in_q[i] && part_flush_i[trk_part_q[i]];
        finished_q[i] <= trk_valid_q[i] && trk_coal_done_q[i] && (trk_count_q[i] == '0) &&
                         !part_flush_i[trk_part_q[i]];
      end
    end
  end

  // Pick one entry to retire: in-budget entries before reclaimed ones, so that reclaimed work never
  // delays an in-budget retire, and within each class finished entries before killed ones
  logic [NumTrk-1:0] finished;
  logic [NumTrk-1:0] killed;
  logic [3:0][NumTrk-1:0] rank_bits;
  logic [3:0] rank_any;
  logic [3:0][TrkIdW-1:0] rank_pick;
  logic pick_valid;
  logic [TrkIdW-1:0] pick;

  // The retire pick needs the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][NumTrk-1:0] rank_hot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign finished = finished_q & trk_valid_q;
  assign killed   = killed_q & trk_valid_q;
  assign rank_bits[0] = finished & ~trk_reclaimed_q;
  assign rank_bits[1] = killed & ~trk_reclaimed_q;
  assign rank_bits[2] = finished & trk_reclaimed_q;
  assign rank_bits[3] = killed & trk_reclaimed_q;

  for (genvar r = 0; r < 4; r++) begin : g_first
    ksc_mem_first #(
        .N(NumTrk)
    ) u_first (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .bits_i(rank_bits[r]),
        .any_o (rank_any[r]),
        .idx_o (rank_pick[r]),
        .hot_o (rank_hot[r])
    );
  end

  always_comb begin
    pick_valid = |rank_any;
    pick = rank_pick[3];
    for (int r = 2; r >= 0; r--) begin
      if (rank_any[r]) begin
        pick = rank_pick[r];
      end
    end
  end

  // Apply coalescer events one cycle late to keep the line pick off the tracker path. No
  // response can meet a line this early, and an entry finishes only on its last line event.
  logic [TrkIdW-1:0] alloc_id;
  logic done_valid_q;
  logic [TrkIdW-1:0] done_id;
  trap_cause_e done_cause_q;
  logic line_valid_q;
  logic [TrkIdW-1:0] line_id;
  logic line_last_q;
  logic [TrkIdW-1:0] rsp_done_id;
  logic [LdDonePorts-1:0][TrkIdW-1:0] ld_done_id;
  logic [LdDonePorts-1:0] ld_done_live;

  assign alloc_id = {issue_i.slot, alloc_entry};
  assign rsp_done_id = {rsp_done_slot_i, rsp_done_entry_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_id <= '0;
      done_cause_q <= TRAP_NONE;
      line_valid_q <= 1'b0;
      line_id <= '0;
      line_last_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid_i;
      done_id <= {done_slot_i, done_entry_i};
      done_cause_q <= done_cause_i;
      line_valid_q <= line_valid_i;
      line_id <= {line_slot_i, line_entry_i};
      line_last_q <= line_last_i;
    end
  end

  // Ignore a returned place whose entry has already retired as killed
  always_comb begin
    for (int k = 0; k < LdDonePorts; k++) begin
      ld_done_id[k]   = {ld_done_slot_i[k], ld_done_entry_i[k]};
      ld_done_live[k] = ld_done_valid_i[k] && trk_valid_q[ld_done_id[k]];
    end
  end

  // Update tracker entries
  always_comb begin
    trk_valid_d = trk_valid_q;
    trk_coal_done_d = trk_coal_done_q;
    trk_err_d = trk_err_q;
    trk_in_d = trk_in_q;
    trk_count_d = trk_count_q;
    trk_sig_d = trk_sig_q;
    trk_cause_d = trk_cause_q;
    for (int i = 0; i < NumTrk; i++) begin
      if (in_valid && (in_id == TrkIdW'(i))) begin
        trk_in_d[i] = 1'b1;
      end
      if (in_fault && (in_id == TrkIdW'(i))) begin
        trk_cause_d[i] = TRAP_FAULT;
      end
      if (done_valid_q && (done_id == TrkIdW'(i))) begin
        trk_coal_done_d[i] = 1'b1;
        trk_cause_d[i] = done_cause_q;
      end
      if (line_valid_q && (line_id == TrkIdW'(i))) begin
        trk_count_d[i] = trk_count_d[i] + 1'b1;
        trk_coal_done_d[i] = trk_coal_done_d[i] || line_last_q;
      end
      for (int k = 0; k < LdDonePorts; k++) begin
        if (ld_done_live[k] && (ld_done_id[k] == TrkIdW'(i))) begin
          trk_count_d[i] = trk_count_d[i] - 1'b1;
          trk_sig_d[i]   = trk_sig_d[i] ^ ld_done_sig_i[k];
        end
      end
      if (rsp_done_valid_i && (rsp_done_id == TrkIdW'(i))) begin
        trk_count_d[i] = trk_count_d[i] - 1'b1;
        trk_err_d[i]   = trk_err_d[i] || rsp_done_err_i;
      end
      if (pick_valid && (pick == TrkIdW'(i))) begin
        trk_valid_d[i] = 1'b0;
      end
      if (alloc_hit[i]) begin
        trk_valid_d[i] = 1'b1;
        trk_coal_done_d[i] = 1'b0;
        trk_err_d[i] = 1'b0;
        trk_in_d[i] = 1'b0;
        trk_count_d[i] = '0;
        trk_sig_d[i] = '0;
        trk_cause_d[i] = TRAP_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= '0;
      trk_coal_done_q <= '0;
      trk_err_q <= '0;
      trk_in_q <= '0;
      trk_count_q <= '0;
      trk_sig_q <= '0;
      trk_cause_q <= '{default: TRAP_NONE};
      trk_part_q <= '0;
      trk_store_q <= '0;
    end else begin
      trk_valid_q <= trk_valid_d;
      trk_coal_done_q <= trk_coal_done_d;
      trk_err_q <= trk_err_d;
      trk_in_q <= trk_in_d;
      trk_count_q <= trk_count_d;
      trk_sig_q <= trk_sig_d;
      trk_cause_q <= trk_cause_d;
      if (alloc) begin
        trk_part_q[alloc_id]  <= issue_i.part;
        trk_store_q[alloc_id] <= alloc_store;
      end
    end
  end

  // Keep what the retire reports
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      trk_seq_q[alloc_id] <= issue_i.seq;
      trk_pc_q[alloc_id] <= issue_i.inst.pc;
      trk_reclaimed_q[alloc_id] <= issue_i.reclaimed;
      trk_win_q[alloc_id] <= issue_i.win;
      trk_wr_kind_q[alloc_id] <= issue_i.inst.wr_kind;
      trk_rd_q[alloc_id] <= issue_i.inst.rd;
    end
  end

  // Retire and release the destination one cycle after the pick
  retire_t retire_q;
  sb_clr_t sb_clr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
      sb_clr_q <= '0;
    end else begin
      trap_cause_e cause;
      slot_t slot;
      slot = pick[TrkIdW-1:TrkW];
      if (killed[pick] && (trk_cause_q[pick] != TRAP_FAULT)) begin
        cause = TRAP_KILLED;
      end else if (trk_cause_q[pick] != TRAP_NONE) begin
        cause = trk_cause_q[pick];
      end else if (trk_err_q[pick]) begin
        cause = TRAP_MEM_ERR;
      end else begin
        cause = TRAP_NONE;
      end

      retire_q.valid <= pick_valid;
      retire_q.part <= trk_part_q[pick];
      retire_q.slot <= slot;
      retire_q.launch_id <= slot_info_i[slot].launch_id;
      retire_q.seq <= trk_seq_q[pick];
      retire_q.pc <= trk_pc_q[pick];
      retire_q.reclaimed <= trk_reclaimed_q[pick];
      retire_q.win <= trk_win_q[pick];
      retire_q.cause <= cause;
      retire_q.sig <= (cause == TRAP_NONE) ? trk_sig_q[pick] : '0;

      sb_clr_q.valid <= pick_valid && (trk_wr_kind_q[pick] != WR_NONE);
      sb_clr_q.slot <= slot;
      sb_clr_q.kind <= trk_wr_kind_q[pick];
      sb_clr_q.idx <= trk_rd_q[pick];
    end
  end

  assign retire_o = retire_q;
  assign sb_clr_o = sb_clr_q;

  // Report free entries and stores per warp
  logic [NumSlots-1:0] trk_avail_q;
  logic [NumSlots-1:0] store_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_avail_q <= '0;
      store_pending_q <= '0;
    end else begin
      for (int w = 0; w < NumSlots; w++) begin
        logic [TrkPerWarp-1:0] valid_next;
        logic [TrkPerWarp-1:0] store_next;
        valid_next = trk_valid_d[w*TrkPerWarp+:TrkPerWarp];
        store_next = trk_store_q[w*TrkPerWarp+:TrkPerWarp];
        if (alloc && (issue_i.slot == SlotW'(w))) begin
          store_next[alloc_entry] = alloc_store;
        end
        trk_avail_q[w] <= !(&valid_next);
        store_pending_q[w] <= |(valid_next & store_next);
      end
    end
  end

  assign trk_avail_o = trk_avail_q;
  assign store_pending_o = store_pending_q;

  // Report partitions holding entries, or holding anything elsewhere in the pipe or in the tracker
  // of the other sub-core
  always_comb begin
    part_busy_o = queue_busy_i | coal_busy_i | table_busy_i | ldbuf_busy_i | peer_busy_i;
    for (int i = 0; i < NumTrk; i++) begin
      if (trk_valid_q[i]) begin
        part_busy_o[trk_part_q[i]] = 1'b1;
      end
    end
  end

  // Check tracker bookkeeping
  `KSC_ASSERT_IF(AllocHasEntry, alloc, alloc_any)
  `KSC_ASSERT_IF(AllocHitMatchesId, alloc, alloc_hit == (NumTrk'(1) << alloc_id))
  `KSC_ASSERT_IF(InHasEntry, in_valid, pend_count_q[mem_in_i.meta.slot] != '0)
  `KSC_ASSERT_IF(InMatchesEntry, in_valid,
                 trk_seq_q[{mem_in_i.meta.slot, mem_in_entry_o}] == mem_in_i.meta.seq)
  `KSC_ASSERT_IF(LineToLiveEntry, line_valid_q, trk_valid_q[line_id] && !trk_coal_done_q[line_id])
  `KSC_ASSERT_IF(RspDoneToLiveEntry, rsp_done_valid_i,
                 trk_valid_q[rsp_done_id] && (trk_count_q[rsp_done_id] != '0))
  `KSC_ASSERT_IF(DoneToLiveEntry, done_valid_q, trk_valid_q[done_id] && !trk_coal_done_q[done_id])
  `KSC_ASSERT_IF(RetireOncePerPick, pick_valid, trk_valid_q[pick])
  `KSC_ASSERT_IF(RetireAfterPlaces, pick_valid && !killed[pick], trk_count_q[pick] == '0)
  `KSC_ASSERT_IF(KilledAfterOperands, pick_valid && killed[pick], trk_in_q[pick])
  `KSC_ASSERT_IF(OperandsOnce, in_valid, !trk_in_q[in_id] && trk_valid_q[in_id])
  `KSC_ASSERT_IF(BudgetRetiresFirst, pick_valid && trk_reclaimed_q[pick],
                 (finished & ~trk_reclaimed_q) == '0 && (killed & ~trk_reclaimed_q) == '0)
  for (genvar k = 0; k < LdDonePorts; k++) begin : g_bank
    `KSC_ASSERT_IF(LoadDoneToLiveEntry, ld_done_live[k] && !part_flush_i[trk_part_q[ld_done_id[k]]],
                   trk_count_q[ld_done_id[k]] != '0)
  end

endmodule
