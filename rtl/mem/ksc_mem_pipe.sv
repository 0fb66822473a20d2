// Memory pipe

`include "ksc_assert.svh"

module ksc_mem_pipe
  import ksc_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    output logic                                      mem_req_valid_o,
    output mem_req_t                                  mem_req_o,
    input  logic                                      mem_req_ready_i,
    input  logic                                      mem_rsp_valid_i,
    input  mem_rsp_t                                  mem_rsp_i,
    output logic                                      mem_rsp_ready_o,
    input  logic                                      mem_idle_i,
    input  part_cfg_t  [NumParts-1:0]                 part_cfg_i,
    input  rank_t                                     rank_i,
    input  slot_info_t [NumSlots-1:0]                 slot_info_i,
    // The active mask of an issue is not needed here, because the execution mask arrives
    // with the operands.
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                                    issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [NumSlots-1:0]                 trk_avail_o,
    output logic       [NumSlots-1:0]                 store_pending_o,
    input  mem_in_t                                   mem_in_i,
    output logic       [NumParts-1:0]                 ctx_ready_o,
    output logic       [NumParts-1:0][MemCreditW-1:0] mem_credit_o,
    output ld_wr_t                                    ld_wr_o,
    input  logic                                      ld_wr_ready_i,
    output sb_clr_t                                   sb_clr_o,
    output retire_t                                   retire_o,
    input  logic       [NumParts-1:0]                 part_flush_i,
    output logic       [NumParts-1:0]                 part_busy_o,
    output logic       [NumParts-1:0][ TagCountW-1:0] tags_held_o,
    output fault_evt_t                                unowned_o
);

  import ksc_isa_pkg::*;

  localparam int unsigned NumTrk = NumSlots * TrkPerWarp;
  localparam int unsigned TrkIdW = SlotW + TrkW;
  localparam int unsigned LineCountW = $clog2(WarpSize + 1);
  localparam int unsigned PendCountW = $clog2(TrkPerWarp + 1);
  localparam int unsigned MemCountW = $clog2(NumSlots * TrkPerWarp + MemCredits + 2);

  // Wait for the memory side to drain after reset
  logic idle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q <= 1'b0;
    end else if (mem_idle_i) begin
      idle_seen_q <= 1'b1;
    end
  end

  // Tracker entries, indexed by {slot, entry}
  logic [NumTrk-1:0] trk_valid_q, trk_valid_d;
  logic [NumTrk-1:0] trk_coal_done_q, trk_coal_done_d;
  logic [NumTrk-1:0] trk_err_q, trk_err_d;
  logic [NumTrk-1:0][LineCountW-1:0] trk_count_q, trk_count_d;
  logic [NumTrk-1:0][DataW-1:0] trk_sig_q, trk_sig_d;
  trap_cause_e [NumTrk-1:0] trk_cause_q, trk_cause_d;
  logic [NumTrk-1:0] trk_store_q;
  part_t [NumTrk-1:0] trk_part_q;
  logic [NumTrk-1:0][SeqW-1:0] trk_seq_q;
  logic [NumTrk-1:0][PcW-1:0] trk_pc_q;
  logic [NumTrk-1:0] trk_reclaimed_q;
  wr_kind_e [NumTrk-1:0] trk_wr_kind_q;
  logic [NumTrk-1:0][RegIdxW-1:0] trk_rd_q;

  // Entries waiting for their operands, oldest first
  logic [NumSlots-1:0][TrkPerWarp-1:0][TrkW-1:0] pend_q, pend_d;
  logic [NumSlots-1:0][PendCountW-1:0] pend_count_q, pend_count_d;
  part_t [NumSlots-1:0] warp_part_q, warp_part_d;

  // Allocate the lowest free entry of the issuing warp
  logic alloc;
  logic [TrkW-1:0] alloc_entry;
  logic alloc_any;

  assign alloc = issue_i.valid && (issue_i.inst.pipe == PIPE_MEM);

  always_comb begin
    alloc_entry = '0;
    alloc_any   = 1'b0;
    for (int e = TrkPerWarp - 1; e >= 0; e--) begin
      if (!trk_valid_q[{issue_i.slot, TrkW'(e)}]) begin
        alloc_entry = TrkW'(e);
        alloc_any   = 1'b1;
      end
    end
  end

  // Match operands to the oldest waiting entry of the warp
  mem_in_t mem_in;
  logic [TrkW-1:0] mem_in_entry;

  always_comb begin
    mem_in = mem_in_i;
    mem_in.valid = mem_in_i.valid && !part_flush_i[mem_in_i.meta.part];
    mem_in_entry = pend_q[mem_in_i.meta.slot][0];
  end

  // Pop and push each warp's queue on its own, so the hand-off decides only the last mux
  always_comb begin
    for (int w = 0; w < NumSlots; w++) begin
      logic pop;
      logic push;
      logic [PendCountW-1:0] kept;
      pop = mem_in.valid && (mem_in_i.meta.slot == SlotW'(w));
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
      if (part_flush_i[warp_part_d[w]]) begin
        pend_count_d[w] = '0;
      end
    end
  end

  always_comb begin
    warp_part_d = warp_part_q;
    if (alloc) begin
      warp_part_d[issue_i.slot] = issue_i.part;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      pend_count_q <= '0;
      warp_part_q <= '0;
    end else begin
      pend_q <= pend_d;
      pend_count_q <= pend_count_d;
      warp_part_q <= warp_part_d;
    end
  end

  // Coalescer
  logic done_valid;
  slot_t done_slot;
  logic [TrkW-1:0] done_entry;
  trap_cause_e done_cause;
  logic line_valid;
  slot_t line_slot;
  logic [TrkW-1:0] line_entry;
  logic line_last;
  logic take_valid;
  logic [MemTagW-1:0] take_tag;
  part_t take_part;
  slot_t take_slot;
  logic [TrkW-1:0] take_entry;
  logic take_load;
  logic [BankW-1:0] take_bank;
  logic [RowW-1:0] take_row;
  logic take_reclaimed;
  mask_t take_lanes;
  logic [WarpSize-1:0][LaneW-1:0] take_offsets;
  logic accept_valid;
  logic [MemTagW-1:0] accept_tag;
  logic accept_orphan;
  logic [NumMemTags-1:0] tag_free;
  logic [NumParts-1:0][TagCountW-1:0] held;
  logic [NumParts-1:0] coal_busy;
  logic [NumParts-1:0] ctx_idle;
  logic [NumParts-1:0] table_busy;

  ksc_mem_coalescer u_coalescer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mem_in_i        (mem_in),
      .mem_in_entry_i  (mem_in_entry),
      .rank_i          (rank_i),
      .part_cfg_i      (part_cfg_i),
      .part_flush_i    (part_flush_i),
      .held_i          (held),
      .tag_free_i      (tag_free),
      .req_enable_i    (idle_seen_q),
      .mem_req_valid_o (mem_req_valid_o),
      .mem_req_o       (mem_req_o),
      .mem_req_ready_i (mem_req_ready_i),
      .ctx_ready_o     (ctx_ready_o),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .done_entry_o    (done_entry),
      .done_cause_o    (done_cause),
      .line_valid_o    (line_valid),
      .line_slot_o     (line_slot),
      .line_entry_o    (line_entry),
      .line_last_o     (line_last),
      .take_valid_o    (take_valid),
      .take_tag_o      (take_tag),
      .take_part_o     (take_part),
      .take_slot_o     (take_slot),
      .take_entry_o    (take_entry),
      .take_load_o     (take_load),
      .take_bank_o     (take_bank),
      .take_row_o      (take_row),
      .take_reclaimed_o(take_reclaimed),
      .take_lanes_o    (take_lanes),
      .take_offsets_o  (take_offsets),
      .accept_valid_o  (accept_valid),
      .accept_tag_o    (accept_tag),
      .accept_orphan_o (accept_orphan),
      .ctx_idle_o      (ctx_idle),
      .part_busy_o     (coal_busy)
  );

  // Count memory credits. A partition's place is taken at issue and stays taken while the
  // operands are collected and while its context coalesces, so a collector unit never holds a
  // memory instruction that the context cannot take. The place is returned when the context
  // is idle with no line left in stage B, and a flush returns it at once.
  logic [NumParts-1:0][MemCreditW-1:0] credit_q, credit_d;
  logic [NumParts-1:0] hold_q, hold_d;
  logic [NumParts-1:0] credit_take;
  logic [NumParts-1:0] credit_return;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic in_now;
      in_now = mem_in.valid && (mem_in_i.meta.part == PartW'(p));
      credit_take[p] = alloc && (issue_i.part == PartW'(p));
      credit_return[p] = hold_q[p] && ctx_idle[p] && !in_now;
      hold_d[p] = in_now || (hold_q[p] && !ctx_idle[p]);
      credit_d[p] = credit_q[p] - MemCreditW'(credit_take[p]) + MemCreditW'(credit_return[p]);
      if (part_flush_i[p]) begin
        hold_d[p]   = 1'b0;
        credit_d[p] = MemCreditW'(MemCredits);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '{default: MemCreditW'(MemCredits)};
      hold_q   <= '0;
    end else begin
      credit_q <= credit_d;
      hold_q   <= hold_d;
    end
  end

  assign mem_credit_o = credit_q;

  // Outstanding table and responses
  logic wr_done_valid;
  slot_t wr_done_slot;
  logic [TrkW-1:0] wr_done_entry;
  logic [DataW-1:0] wr_done_sig;
  logic rsp_done_valid;
  slot_t rsp_done_slot;
  logic [TrkW-1:0] rsp_done_entry;
  logic rsp_done_err;

  ksc_mem_table u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .take_valid_i    (take_valid),
      .take_tag_i      (take_tag),
      .take_part_i     (take_part),
      .take_slot_i     (take_slot),
      .take_entry_i    (take_entry),
      .take_load_i     (take_load),
      .take_bank_i     (take_bank),
      .take_row_i      (take_row),
      .take_reclaimed_i(take_reclaimed),
      .take_lanes_i    (take_lanes),
      .take_offsets_i  (take_offsets),
      .accept_valid_i  (accept_valid),
      .accept_tag_i    (accept_tag),
      .accept_orphan_i (accept_orphan),
      .mem_rsp_valid_i (mem_rsp_valid_i),
      .mem_rsp_i       (mem_rsp_i),
      .mem_rsp_ready_o (mem_rsp_ready_o),
      .rsp_enable_i    (idle_seen_q),
      .rank_i          (rank_i),
      .part_cfg_i      (part_cfg_i),
      .part_flush_i    (part_flush_i),
      .ld_wr_o         (ld_wr_o),
      .ld_wr_ready_i   (ld_wr_ready_i),
      .wr_done_valid_o (wr_done_valid),
      .wr_done_slot_o  (wr_done_slot),
      .wr_done_entry_o (wr_done_entry),
      .wr_done_sig_o   (wr_done_sig),
      .rsp_done_valid_o(rsp_done_valid),
      .rsp_done_slot_o (rsp_done_slot),
      .rsp_done_entry_o(rsp_done_entry),
      .rsp_done_err_o  (rsp_done_err),
      .tag_free_o      (tag_free),
      .held_o          (held),
      .part_busy_o     (table_busy),
      .unowned_o       (unowned_o)
  );

  assign tags_held_o = held;

  // Note finished and killed entries a cycle ahead of the pick. An entry picked in the cycle
  // before is masked by its cleared valid bit, and an entry that finished before a flush may
  // still retire normally in the first cycle of the flush.
  logic [NumTrk-1:0] finished_q;
  logic [NumTrk-1:0] killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
      killed_q   <= '0;
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        killed_q[i] <= trk_valid_q[i] && part_flush_i[trk_part_q[i]];
        finished_q[i] <= trk_valid_q[i] && trk_coal_done_q[i] && (trk_count_q[i] == '0) &&
                         !part_flush_i[trk_part_q[i]];
      end
    end
  end

  // Find the lowest set bit in a balanced tree, because a priority chain over every entry is
  // too slow for the retire pick
  function automatic logic [TrkIdW:0] lowest_entry(input logic [NumTrk-1:0] bits);
    logic [NumTrk-1:0] any;
    logic [NumTrk-1:0][TrkIdW-1:0] index;
    any = bits;
    for (int i = 0; i < NumTrk; i++) begin
      index[i] = TrkIdW'(i);
    end
    for (int level = 0; level < TrkIdW; level++) begin
      for (int i = 0; i < (NumTrk >> (level + 1)); i++) begin
        index[i] = any[2*i] ? index[2*i] : index[2*i+1];
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // Pick one entry to retire, finished ones before killed ones
  logic [NumTrk-1:0] killed;
  logic pick_valid;
  logic [TrkIdW-1:0] pick;

  always_comb begin
    logic [NumTrk-1:0] finished;
    logic [  TrkIdW:0] pick_finished;
    logic [  TrkIdW:0] pick_killed;
    finished = finished_q & trk_valid_q;
    killed = killed_q & trk_valid_q;
    pick_finished = lowest_entry(finished);
    pick_killed = lowest_entry(killed);
    pick_valid = pick_finished[TrkIdW] || pick_killed[TrkIdW];
    pick = pick_finished[TrkIdW] ? pick_finished[TrkIdW-1:0] : pick_killed[TrkIdW-1:0];
  end

  // Update tracker entries
  logic [TrkIdW-1:0] alloc_id;
  logic [TrkIdW-1:0] done_id;
  logic [TrkIdW-1:0] line_id;
  logic [TrkIdW-1:0] wr_done_id;
  logic [TrkIdW-1:0] rsp_done_id;

  assign alloc_id = {issue_i.slot, alloc_entry};
  // Apply coalescer events one cycle late to keep the line pick off the tracker path. No
  // response can meet a line this early, and an entry finishes only on its last line event.
  logic done_valid_q;
  trap_cause_e done_cause_q;
  logic line_valid_q;
  logic line_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_id <= '0;
      done_cause_q <= TRAP_NONE;
      line_valid_q <= 1'b0;
      line_id <= '0;
      line_last_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid;
      done_id <= {done_slot, done_entry};
      done_cause_q <= done_cause;
      line_valid_q <= line_valid;
      line_id <= {line_slot, line_entry};
      line_last_q <= line_last;
    end
  end

  // Apply a load write to its entry one cycle late, because the write's handshake arrives late
  // from the writeback arbiter. The entry cannot finish before this count, so nothing else waits.
  logic wr_done_valid_q;
  logic [DataW-1:0] wr_done_sig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_q <= 1'b0;
      wr_done_id <= '0;
    end else begin
      wr_done_valid_q <= wr_done_valid;
      wr_done_id <= {wr_done_slot, wr_done_entry};
    end
  end

  always_ff @(posedge clk_i) begin
    wr_done_sig_q <= wr_done_sig;
  end

  assign rsp_done_id = {rsp_done_slot, rsp_done_entry};

  always_comb begin
    trk_valid_d = trk_valid_q;
    trk_coal_done_d = trk_coal_done_q;
    trk_err_d = trk_err_q;
    trk_count_d = trk_count_q;
    trk_sig_d = trk_sig_q;
    trk_cause_d = trk_cause_q;
    for (int i = 0; i < NumTrk; i++) begin
      if (done_valid_q && (done_id == TrkIdW'(i))) begin
        trk_coal_done_d[i] = 1'b1;
        trk_cause_d[i] = done_cause_q;
      end
      if (line_valid_q && (line_id == TrkIdW'(i))) begin
        trk_count_d[i] = trk_count_d[i] + 1'b1;
        trk_coal_done_d[i] = trk_coal_done_d[i] || line_last_q;
      end
      if (wr_done_valid_q && (wr_done_id == TrkIdW'(i))) begin
        trk_count_d[i] = trk_count_d[i] - 1'b1;
        trk_sig_d[i]   = trk_sig_d[i] ^ wr_done_sig_q;
      end
      if (rsp_done_valid && (rsp_done_id == TrkIdW'(i))) begin
        trk_count_d[i] = trk_count_d[i] - 1'b1;
        trk_err_d[i]   = trk_err_d[i] || rsp_done_err;
      end
      if (pick_valid && (pick == TrkIdW'(i))) begin
        trk_valid_d[i] = 1'b0;
      end
      if (alloc && (alloc_id == TrkIdW'(i))) begin
        trk_valid_d[i] = 1'b1;
        trk_coal_done_d[i] = 1'b0;
        trk_err_d[i] = 1'b0;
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
      trk_count_q <= '0;
      trk_sig_q <= '0;
      trk_cause_q <= '{default: TRAP_NONE};
      trk_part_q <= '0;
      trk_store_q <= '0;
    end else begin
      trk_valid_q <= trk_valid_d;
      trk_coal_done_q <= trk_coal_done_d;
      trk_err_q <= trk_err_d;
      trk_count_q <= trk_count_d;
      trk_sig_q <= trk_sig_d;
      trk_cause_q <= trk_cause_d;
      if (alloc) begin
        trk_part_q[alloc_id] <= issue_i.part;
        trk_store_q[alloc_id] <= (issue_i.inst.opcode == OP_STG) || (issue_i.inst.opcode == OP_STS);
      end
    end
  end

  // Keep what the retire reports
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      trk_seq_q[alloc_id] <= issue_i.seq;
      trk_pc_q[alloc_id] <= issue_i.inst.pc;
      trk_reclaimed_q[alloc_id] <= issue_i.reclaimed;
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
      if (killed[pick]) begin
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
          store_next[alloc_entry] = (issue_i.inst.opcode == OP_STG) ||
                                    (issue_i.inst.opcode == OP_STS);
        end
        trk_avail_q[w] <= !(&valid_next);
        store_pending_q[w] <= |(valid_next & store_next);
      end
    end
  end

  assign trk_avail_o = trk_avail_q;
  assign store_pending_o = store_pending_q;

  // Report partitions holding tags, entries or work in flight
  always_comb begin
    part_busy_o = coal_busy | table_busy;
    for (int i = 0; i < NumTrk; i++) begin
      if (trk_valid_q[i]) begin
        part_busy_o[trk_part_q[i]] = 1'b1;
      end
    end
  end

  // Check tracker bookkeeping
  `KSC_ASSERT_IF(AllocHasEntry, alloc, alloc_any)
  `KSC_ASSERT_IF(InHasEntry, mem_in.valid, pend_count_q[mem_in_i.meta.slot] != '0)
  `KSC_ASSERT_IF(InMatchesEntry, mem_in.valid,
                 trk_seq_q[{mem_in_i.meta.slot, mem_in_entry}] == mem_in_i.meta.seq)
  `KSC_ASSERT_IF(LineToLiveEntry, line_valid_q, trk_valid_q[line_id] && !trk_coal_done_q[line_id])
  `KSC_ASSERT_IF(WriteDoneToLiveEntry, wr_done_valid_q,
                 trk_valid_q[wr_done_id] && (trk_count_q[wr_done_id] != '0))
  `KSC_ASSERT_IF(RspDoneToLiveEntry, rsp_done_valid,
                 trk_valid_q[rsp_done_id] && (trk_count_q[rsp_done_id] != '0))
  `KSC_ASSERT_IF(BothDoneCounted, wr_done_valid_q && rsp_done_valid && (wr_done_id == rsp_done_id),
                 trk_count_q[wr_done_id] >= LineCountW'(2))
  `KSC_ASSERT_IF(DoneToLiveEntry, done_valid_q, trk_valid_q[done_id] && !trk_coal_done_q[done_id])
  `KSC_ASSERT_IF(RetireOncePerPick, pick_valid, trk_valid_q[pick])

`ifdef KSC_ASSERTIONS_ON
  // Check the memory credits: every place is free, waiting for operands or coalescing
  logic [NumParts-1:0][MemCountW-1:0] places_held;

  always_comb begin
    places_held = '0;
    for (int p = 0; p < NumParts; p++) begin
      places_held[p] = MemCountW'(credit_q[p]) + MemCountW'(hold_q[p]);
      for (int w = 0; w < NumSlots; w++) begin
        if (warp_part_q[w] == PartW'(p)) begin
          places_held[p] = places_held[p] + MemCountW'(pend_count_q[w]);
        end
      end
    end
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_credit
    `KSC_ASSERT(CreditConserved, places_held[p] == MemCountW'(MemCredits))
    `KSC_ASSERT_IF(IssueHasCredit, alloc && (issue_i.part == PartW'(p)), credit_q[p] != '0)
    `KSC_ASSERT_IF(HandOffToFreeContext, mem_in.valid && (mem_in_i.meta.part == PartW'(p)),
                   !hold_q[p] && ctx_idle[p])
  end
`endif

endmodule
