// Writeback arbiter

`include "ksc_assert.svh"

module ksc_writeback
  import ksc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  pipe_rsp_t                    int_rsp_i,
    input  pipe_rsp_t                    fma_rsp_i,
    input  pipe_drop_t                   int_drop_i,
    input  pipe_drop_t                   fma_drop_i,
    output pool_credit_t                 int_pool_credit_o,
    output pool_credit_t                 fma_pool_credit_o,
    input  ld_wr_t                       ld_wr_i,
    output logic         [ NumBanks-1:0] ld_wr_free_o,
    output logic         [ NumBanks-1:0] ld_wr_reclaim_free_o,
    input  ld_lend_t     [ NumBanks-1:0] ld_lend_i,
    input  clr_req_t     [ NumBanks-1:0] clr_req_i,
    output logic         [ NumBanks-1:0] clr_ready_o,
    input  logic         [ NumBanks-1:0] wr_blocked_i,
    input  rank_t                        rank_i,
    input  slot_info_t   [ NumSlots-1:0] slot_info_i,
    output rf_wr_t       [ NumBanks-1:0] rf_wr_o,
    output pred_wr_t     [NumPredWr-1:0] pred_wr_o,
    output sb_clr_t                      int_sb_clr_o,
    output sb_clr_t                      fma_sb_clr_o,
    output retire_t                      int_retire_o,
    output retire_t                      fma_retire_o,
    input  logic         [ NumParts-1:0] part_flush_i,
    output logic         [ NumParts-1:0] part_busy_o
);

  import ksc_isa_pkg::*;

  localparam int unsigned NumPools = 2;
  localparam int unsigned PoolInt = 0;
  localparam int unsigned PoolFma = 1;
  localparam int unsigned Entries = PoolEntries + ReclaimPoolEntries + DropPoolEntries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned SlotIdxW = $clog2(LdWrSlots);
  // Age matrix rows: INT entries, FMA entries, the ordinary load places of each bank, then the
  // reclaim place of each bank
  localparam int unsigned AgedLoad = NumPools * Entries;
  localparam int unsigned AgedReclaim = AgedLoad + NumBanks * LdWrSlots;
  localparam int unsigned NumAged = AgedReclaim + NumBanks;

  // Pools
  pipe_rsp_t [NumPools-1:0] pool_rsp;
  pipe_drop_t [NumPools-1:0] pool_drop;
  logic [NumPools-1:0][IdxW-1:0] pool_drop_idx;
  logic [NumPools-1:0] pool_drain;
  logic [NumPools-1:0] side_valid;
  logic [NumPools-1:0] side_drop;
  logic [NumPools-1:0] side_drain;
  meta_t [NumPools-1:0] side_meta;
  logic [NumPools-1:0] pool_alloc;
  logic [NumPools-1:0][IdxW-1:0] pool_alloc_idx;
  logic [NumPools-1:0] pick_valid;
  logic [NumPools-1:0] pick_full;
  logic [NumPools-1:0][Entries-1:0] pick_sel;
  logic [NumPools-1:0] pick_reclaim;
  logic [NumPools-1:0] pick_drop;
  logic [NumPools-1:0][PartW:0] pick_key;
  logic [NumPools-1:0] pick_bank;
  logic [NumPools-1:0] pick_killed;
  meta_t [NumPools-1:0] pick_meta;
  mask_t [NumPools-1:0] pick_mask;
  warp_data_t [NumPools-1:0] pick_data;
  mask_t [NumPools-1:0] pick_pred;
  logic [NumPools-1:0][DataW-1:0] pick_sig;
  logic [NumPools-1:0][NumParts-1:0] pool_busy_next;
  logic [NumAged-1:0][NumAged-1:0] older_q, older_d;

  assign pool_rsp[PoolInt]  = int_rsp_i;
  assign pool_rsp[PoolFma]  = fma_rsp_i;
  assign pool_drop[PoolInt] = int_drop_i;
  assign pool_drop[PoolFma] = fma_drop_i;

  // Take the rank one cycle late, so the scheduler's register does not reach the write ports
  rank_t rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else begin
      rank_q <= rank_i;
    end
  end

  for (genvar k = 0; k < NumPools; k++) begin : g_pool
    logic [Entries-1:0][Entries-1:0] pool_older;

    for (genvar i = 0; i < Entries; i++) begin : g_row
      for (genvar j = 0; j < Entries; j++) begin : g_col
        assign pool_older[i][j] = older_q[k*Entries+i][k*Entries+j];
      end
    end

    ksc_wb_pool u_pool (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rsp_i         (pool_rsp[k]),
        .drop_i        (pool_drop[k]),
        .rank_i        (rank_q),
        .part_flush_i  (part_flush_i),
        .wr_blocked_i  (wr_blocked_i),
        .older_i       (pool_older),
        .drain_i       (pool_drain[k]),
        .side_drain_i  (side_drain[k]),
        .alloc_valid_o (pool_alloc[k]),
        .alloc_idx_o   (pool_alloc_idx[k]),
        .drop_idx_o    (pool_drop_idx[k]),
        .pick_valid_o  (pick_valid[k]),
        .pick_full_o   (pick_full[k]),
        .pick_sel_o    (pick_sel[k]),
        .pick_reclaim_o(pick_reclaim[k]),
        .pick_drop_o   (pick_drop[k]),
        .pick_key_o    (pick_key[k]),
        .pick_bank_o   (pick_bank[k]),
        .pick_killed_o (pick_killed[k]),
        .pick_meta_o   (pick_meta[k]),
        .pick_mask_o   (pick_mask[k]),
        .pick_data_o   (pick_data[k]),
        .pick_pred_o   (pick_pred[k]),
        .pick_sig_o    (pick_sig[k]),
        .side_valid_o  (side_valid[k]),
        .side_drop_o   (side_drop[k]),
        .side_meta_o   (side_meta[k]),
        .busy_next_o   (pool_busy_next[k])
    );
  end

  // Count the reserved cycle of each period
  logic [ReservedPeriodW-1:0] phase_q;
  logic reserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign reserved = (phase_q == '0);

  // Take the flush one cycle late for the held load writes
  logic [NumParts-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      flush_q <= part_flush_i;
    end
  end

  // Hold load writes per bank, a reclaimed load's own write in the bank's reclaim place
  logic [NumBanks-1:0] load_take;
  logic [NumBanks-1:0] load_leave;
  logic [NumBanks-1:0][SlotIdxW-1:0] load_tail;
  logic [NumBanks-1:0][SlotIdxW-1:0] load_head_idx;
  ld_wr_t [NumBanks-1:0] load_head;
  logic [NumBanks-1:0][LdWrSlotW-1:0] load_count;
  logic [NumBanks-1:0][NumParts-1:0] load_busy_next;
  logic [NumBanks-1:0] reclaim_take;
  logic [NumBanks-1:0] reclaim_leave;
  ld_wr_t [NumBanks-1:0] reclaim_load;

  for (genvar b = 0; b < NumBanks; b++) begin : g_load
    assign load_take[b] = ld_wr_i.valid && (ld_wr_i.bank == BankW'(b)) && !ld_wr_i.own_reclaimed;
    assign reclaim_take[b] = ld_wr_i.valid && (ld_wr_i.bank == BankW'(b)) && ld_wr_i.own_reclaimed;

    ksc_wb_load_queue #(
        .Bank(b)
    ) u_queue (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .take_i         (load_take[b]),
        .reclaim_take_i (reclaim_take[b]),
        .ld_wr_i        (ld_wr_i),
        .leave_i        (load_leave[b]),
        .reclaim_leave_i(reclaim_leave[b]),
        .tail_idx_o     (load_tail[b]),
        .head_idx_o     (load_head_idx[b]),
        .head_o         (load_head[b]),
        .reclaim_o      (reclaim_load[b]),
        .count_o        (load_count[b]),
        .busy_next_o    (load_busy_next[b])
    );
  end

  // Rank each head by its own lent key or the lend of the loads still waiting for its bank. A
  // reclaim place competes at the key of its owner's reclaimed class and is never lent.
  logic [NumBanks-1:0] load_drop;
  logic [NumBanks-1:0] load_want;
  logic [NumBanks-1:0][PartW:0] load_key;
  logic [NumBanks-1:0] reclaim_drop;
  logic [NumBanks-1:0] reclaim_want;
  logic [NumBanks-1:0][PartW:0] reclaim_key;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [PartW:0] lend_key;
      load_drop[b] = load_head[b].valid && flush_q[load_head[b].owner];
      load_want[b] = load_head[b].valid && !flush_q[load_head[b].owner];
      load_key[b] = rank_key(rank_q, load_head[b].part, load_head[b].reclaimed);
      lend_key = rank_key(rank_q, ld_lend_i[b].part, ld_lend_i[b].reclaimed);
      if (ld_lend_i[b].valid && (lend_key > load_key[b])) begin
        load_key[b] = lend_key;
      end

      reclaim_drop[b] = reclaim_load[b].valid && flush_q[reclaim_load[b].owner];
      reclaim_want[b] = reclaim_load[b].valid && !flush_q[reclaim_load[b].owner];
      reclaim_key[b]  = rank_key(rank_q, reclaim_load[b].owner, 1'b1);
    end
  end

  // Compare the two pool picks by age
  logic int_older_than_fma;

  always_comb begin
    int_older_than_fma = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        int_older_than_fma |= pick_sel[PoolInt][i] && pick_sel[PoolFma][j] &&
                              older_q[PoolInt*Entries+i][PoolFma*Entries+j];
      end
    end
  end

  // Compare each pool pick with the head load write and the reclaim place of each bank by age
  logic [NumBanks-1:0][NumPools-1:0] pool_older_than_load;
  logic [NumBanks-1:0][NumPools-1:0] pool_older_than_reclaim;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumPools; k++) begin
        pool_older_than_load[b][k] = 1'b0;
        pool_older_than_reclaim[b][k] = 1'b0;
        for (int i = 0; i < Entries; i++) begin
          pool_older_than_load[b][k] |=
              pick_sel[k][i] &&
              older_q[k*Entries+i][AgedLoad+b*LdWrSlots+int'(load_head_idx[b])];
          pool_older_than_reclaim[b][k] |= pick_sel[k][i] && older_q[k*Entries+i][AgedReclaim+b];
        end
      end
    end
  end

  // Hold the clear handshake. A clear granted in one cycle is acknowledged in the next, while
  // its write reaches the bank, and a clear counts as waiting from its second cycle.
  logic [NumBanks-1:0] clr_grant_q;
  logic [NumBanks-1:0] clr_wait_q;
  logic [NumBanks-1:0] clr_live;
  logic [NumBanks-1:0] clr_reserved;
  logic [NumBanks-1:0] grant_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clr_grant_q <= '0;
      clr_wait_q  <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        clr_grant_q[b] <= grant_clear[b];
        clr_wait_q[b]  <= clr_req_i[b].valid && !clr_grant_q[b] && !grant_clear[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      clr_live[b] = clr_req_i[b].valid && !clr_grant_q[b];
      clr_reserved[b] = reserved && clr_wait_q[b];
    end
  end

  // Offer each pool pick to its bank, as an ordinary or a reclaimed request. A pick of a flushed
  // partition needs no bank.
  logic [NumPools-1:0] pick_writes;
  logic [NumBanks-1:0][NumPools-1:0] offer;
  logic [NumBanks-1:0][NumPools-1:0] reclaim_offer;

  always_comb begin
    for (int k = 0; k < NumPools; k++) begin
      pick_writes[k] = pick_full[k] && !pick_killed[k] && (pick_meta[k].trap == TRAP_NONE) &&
                       (pick_meta[k].wr_kind == WR_REG);
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumPools; k++) begin
        offer[b][k] = pick_writes[k] && (pick_meta[k].dst_bank == BankW'(b)) && !pick_reclaim[k];
        reclaim_offer[b][k] = pick_writes[k] && (pick_meta[k].dst_bank == BankW'(b)) &&
                              pick_reclaim[k];
      end
    end
  end

  // Rank the two offers and the head load write of each bank by key, then age
  logic int_beats_fma;
  logic [NumBanks-1:0][NumPools-1:0] pool_beats_load;
  logic [NumBanks-1:0][NumPools-1:0] pool_first;
  logic [NumBanks-1:0] load_first;

  assign int_beats_fma = (pick_key[PoolInt] > pick_key[PoolFma]) ||
                         ((pick_key[PoolInt] == pick_key[PoolFma]) && int_older_than_fma);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumPools; k++) begin
        pool_beats_load[b][k] = (pick_key[k] > load_key[b]) ||
                                ((pick_key[k] == load_key[b]) && pool_older_than_load[b][k]);
      end
      pool_first[b][PoolInt] = offer[b][PoolInt] && (!offer[b][PoolFma] || int_beats_fma) &&
                               (!load_want[b] || pool_beats_load[b][PoolInt]);
      pool_first[b][PoolFma] = offer[b][PoolFma] && (!offer[b][PoolInt] || !int_beats_fma) &&
                               (!load_want[b] || pool_beats_load[b][PoolFma]);
      load_first[b] = load_want[b] &&
                      (!offer[b][PoolInt] || !pool_beats_load[b][PoolInt]) &&
                      (!offer[b][PoolFma] || !pool_beats_load[b][PoolFma]);
    end
  end

  // Rank the reclaimed requests of each bank the same way among themselves
  logic [NumBanks-1:0][NumPools-1:0] pool_beats_reclaim;
  logic [NumBanks-1:0][NumPools-1:0] reclaim_pool_first;
  logic [NumBanks-1:0] reclaim_load_first;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumPools; k++) begin
        pool_beats_reclaim[b][k] = (pick_key[k] > reclaim_key[b]) ||
                                   ((pick_key[k] == reclaim_key[b]) &&
                                    pool_older_than_reclaim[b][k]);
      end
      reclaim_pool_first[b][PoolInt] =
          reclaim_offer[b][PoolInt] && (!reclaim_offer[b][PoolFma] || int_beats_fma) &&
          (!reclaim_want[b] || pool_beats_reclaim[b][PoolInt]);
      reclaim_pool_first[b][PoolFma] =
          reclaim_offer[b][PoolFma] && (!reclaim_offer[b][PoolInt] || !int_beats_fma) &&
          (!reclaim_want[b] || pool_beats_reclaim[b][PoolFma]);
      reclaim_load_first[b] =
          reclaim_want[b] &&
          (!reclaim_offer[b][PoolInt] || !pool_beats_reclaim[b][PoolInt]) &&
          (!reclaim_offer[b][PoolFma] || !pool_beats_reclaim[b][PoolFma]);
    end
  end

  // Arbitrate each bank write port. Reclaimed requests take only a cycle that no in-budget
  // request and no clear wants, so that the grants, clears and ages of in-budget work run as
  // they would without them.
  logic [NumBanks-1:0] ordinary_want;
  logic [NumBanks-1:0] reclaim_open;
  logic [NumBanks-1:0] grant_load;
  logic [NumBanks-1:0] grant_reclaim_load;
  logic [NumBanks-1:0][NumPools-1:0] grant_pool;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      ordinary_want[b] = (offer[b] != '0) || load_want[b];
      reclaim_open[b] = !ordinary_want[b] && !clr_live[b] && !wr_blocked_i[b] && !clr_reserved[b];

      grant_load[b] = load_first[b] && !wr_blocked_i[b] && !clr_reserved[b];
      grant_reclaim_load[b] = reclaim_load_first[b] && reclaim_open[b];

      // Give clears the reserved cycle and any cycle without in-budget requests
      grant_clear[b] = clr_live[b] && !wr_blocked_i[b] && (clr_reserved[b] || !ordinary_want[b]);

      for (int k = 0; k < NumPools; k++) begin
        grant_pool[b][k] = (pool_first[b][k] && !wr_blocked_i[b] && !clr_reserved[b]) ||
                           (reclaim_pool_first[b][k] && reclaim_open[b]);
      end

      load_leave[b] = grant_load[b] || load_drop[b];
      reclaim_leave[b] = grant_reclaim_load[b] || reclaim_drop[b];
    end
  end

  // Drain a pick that needs no bank or won its bank
  always_comb begin
    for (int k = 0; k < NumPools; k++) begin
      logic granted;
      granted = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        granted |= grant_pool[b][k];
      end
      pool_drain[k] = pick_valid[k] && (!pick_bank[k] || granted);
      side_drain[k] = side_valid[k] && !pool_drain[k];
    end
  end

  assign clr_ready_o = clr_grant_q;

  // Form the bank writes of this cycle
  rf_wr_t [NumBanks-1:0] rf_wr_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_wr_d[b] = '0;
      if (grant_clear[b]) begin
        rf_wr_d[b].valid = 1'b1;
        rf_wr_d[b].row   = clr_req_i[b].row;
        rf_wr_d[b].mask  = '1;
      end else if (grant_load[b]) begin
        rf_wr_d[b].valid = 1'b1;
        rf_wr_d[b].row   = load_head[b].row;
        rf_wr_d[b].mask  = load_head[b].mask;
        rf_wr_d[b].data  = load_head[b].data;
      end else if (grant_reclaim_load[b]) begin
        rf_wr_d[b].valid = 1'b1;
        rf_wr_d[b].row   = reclaim_load[b].row;
        rf_wr_d[b].mask  = reclaim_load[b].mask;
        rf_wr_d[b].data  = reclaim_load[b].data;
      end else begin
        for (int k = 0; k < NumPools; k++) begin
          if (grant_pool[b][k] && !pick_killed[k]) begin
            rf_wr_d[b].valid = 1'b1;
            rf_wr_d[b].row   = pick_meta[k].dst_row;
            rf_wr_d[b].mask  = pick_mask[k];
            rf_wr_d[b].data  = pick_data[k];
          end
        end
      end
    end
  end

  // Form predicate writes, scoreboard releases and retires
  pred_wr_t [NumPools-1:0] pred_wr_d;
  sb_clr_t  [NumPools-1:0] sb_clr_d;
  retire_t  [NumPools-1:0] retire_d;

  always_comb begin
    for (int k = 0; k < NumPools; k++) begin
      logic clean;
      logic leave;
      logic leave_killed;
      // The destination fields of the leaving entry are used by the bank write alone
      /* verilator lint_off UNUSEDSIGNAL */
      meta_t leave_meta;
      /* verilator lint_on UNUSEDSIGNAL */
      clean = pool_drain[k] && !pick_killed[k] && (pick_meta[k].trap == TRAP_NONE);
      leave = pool_drain[k] || side_drain[k];
      leave_killed = pool_drain[k] ? pick_killed[k] : 1'b1;
      leave_meta = pool_drain[k] ? pick_meta[k] : side_meta[k];

      pred_wr_d[k] = '0;
      pred_wr_d[k].valid = clean && (pick_meta[k].wr_kind == WR_PRED);
      pred_wr_d[k].slot = pick_meta[k].slot;
      pred_wr_d[k].idx = pick_meta[k].rd[PredIdxW-1:0];
      pred_wr_d[k].mask = pick_mask[k];
      pred_wr_d[k].value = pick_pred[k];

      sb_clr_d[k] = '0;
      sb_clr_d[k].valid = leave && (leave_meta.wr_kind != WR_NONE);
      sb_clr_d[k].slot = leave_meta.slot;
      sb_clr_d[k].kind = leave_meta.wr_kind;
      sb_clr_d[k].idx = leave_meta.rd;

      retire_d[k] = '0;
      retire_d[k].valid = leave;
      retire_d[k].part = leave_meta.part;
      retire_d[k].slot = leave_meta.slot;
      retire_d[k].launch_id = slot_info_i[leave_meta.slot].launch_id;
      retire_d[k].seq = leave_meta.seq;
      retire_d[k].pc = leave_meta.pc;
      retire_d[k].reclaimed = leave_meta.reclaimed;
      retire_d[k].win = leave_meta.win;
      retire_d[k].cause = (leave_killed && (leave_meta.trap != TRAP_FAULT)) ? TRAP_KILLED :
                                                                              leave_meta.trap;
      retire_d[k].sig = clean ? pick_sig[k] : '0;
    end
  end

  // Register every output toward the register file, the scoreboard and retirement. A write
  // granted in one cycle reaches its bank in the next, which the bank's blocked flag allows for.
  logic [NumBanks-1:0] wr_valid_q;
  logic [NumBanks-1:0][RowW-1:0] wr_row_q;
  mask_t [NumBanks-1:0] wr_mask_q;
  warp_data_t [NumBanks-1:0] wr_data_q;
  pred_wr_t [NumPools-1:0] pred_wr_q;
  sb_clr_t [NumPools-1:0] sb_clr_q;
  retire_t [NumPools-1:0] retire_q;
  pool_credit_t [NumPools-1:0] credit_q;
  logic [NumBanks-1:0] free_q;
  logic [NumBanks-1:0] reclaim_free_q;
  logic [NumParts-1:0] busy_q;
  logic [NumParts-1:0] busy_next;

  always_comb begin
    busy_next = pool_busy_next[PoolInt] | pool_busy_next[PoolFma];
    for (int b = 0; b < NumBanks; b++) begin
      busy_next |= load_busy_next[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q     <= '0;
      wr_row_q       <= '0;
      wr_mask_q      <= '0;
      pred_wr_q      <= '0;
      sb_clr_q       <= '0;
      retire_q       <= '0;
      credit_q       <= '0;
      free_q         <= '0;
      reclaim_free_q <= '0;
      busy_q         <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        wr_valid_q[b] <= rf_wr_d[b].valid;
        wr_row_q[b]   <= rf_wr_d[b].row;
        wr_mask_q[b]  <= rf_wr_d[b].mask;
      end
      pred_wr_q <= pred_wr_d;
      sb_clr_q  <= sb_clr_d;
      retire_q  <= retire_d;
      for (int k = 0; k < NumPools; k++) begin
        credit_q[k].ordinary <= pool_drain[k] && !pick_reclaim[k];
        credit_q[k].reclaim  <= (pool_drain[k] && pick_reclaim[k] && !pick_drop[k]) ||
                                (side_drain[k] && !side_drop[k]);
        credit_q[k].drop     <= (pool_drain[k] && pick_drop[k]) || (side_drain[k] && side_drop[k]);
      end
      free_q    <= load_leave;
      reclaim_free_q <= reclaim_leave;
      busy_q    <= busy_next;
    end
  end

  // Write data needs no reset
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (rf_wr_d[b].valid) begin
        wr_data_q[b] <= rf_wr_d[b].data;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_wr_o[b].valid = wr_valid_q[b];
      rf_wr_o[b].row   = wr_row_q[b];
      rf_wr_o[b].mask  = wr_mask_q[b];
      rf_wr_o[b].data  = wr_data_q[b];
    end
  end

  assign pred_wr_o = pred_wr_q;
  assign int_sb_clr_o = sb_clr_q[PoolInt];
  assign fma_sb_clr_o = sb_clr_q[PoolFma];
  assign int_retire_o = retire_q[PoolInt];
  assign fma_retire_o = retire_q[PoolFma];
  assign int_pool_credit_o = credit_q[PoolInt];
  assign fma_pool_credit_o = credit_q[PoolFma];

  // Age pool entries from half 0 or the drop, and load writes from their arrival
  always_comb begin
    older_d = older_q;
    for (int n = 0; n < NumAged; n++) begin
      logic fresh;
      if (n >= AgedReclaim) begin
        fresh = reclaim_take[n-AgedReclaim];
      end else if (n >= AgedLoad) begin
        fresh = load_take[(n-AgedLoad)/LdWrSlots] &&
                (load_tail[(n-AgedLoad)/LdWrSlots] == SlotIdxW'((n - AgedLoad) % LdWrSlots));
      end else begin
        fresh = (pool_alloc[n/Entries] && (pool_alloc_idx[n/Entries] == IdxW'(n % Entries))) ||
                (pool_drop[n/Entries].valid && (pool_drop_idx[n/Entries] == IdxW'(n % Entries)));
      end
      if (fresh) begin
        for (int m = 0; m < NumAged; m++) begin
          older_d[n][m] = 1'b0;
          older_d[m][n] = (m != n);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  assign part_busy_o = busy_q;
  assign ld_wr_free_o = free_q;
  assign ld_wr_reclaim_free_o = reclaim_free_q;

  // Check the write ports and the held load writes
  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `KSC_ASSERT(NoGrantWhenBlocked, !(rf_wr_d[b].valid && wr_blocked_i[b]))
    `KSC_ASSERT(OneSourcePerBank, $onehot0(
                {grant_pool[b], grant_load[b], grant_reclaim_load[b], grant_clear[b]}))
    `KSC_ASSERT_IF(ReclaimedOnlyWhenIdle,
                   grant_reclaim_load[b] || ((grant_pool[b] & reclaim_offer[b]) != '0),
                   !ordinary_want[b] && !clr_live[b])
    `KSC_ASSERT_IF(ReclaimPlaceHasRoom, reclaim_take[b], !reclaim_load[b].valid)
    `KSC_ASSERT_IF(ReclaimPlaceOnlyOwnReclaimed, reclaim_load[b].valid,
                   reclaim_load[b].own_reclaimed)
    `KSC_ASSERT(ReclaimFreeAfterLeave, ld_wr_reclaim_free_o[b] == $past(reclaim_leave[b]))
    `KSC_ASSERT_IF(ReclaimDropOnlyFlushed, reclaim_drop[b],
                   !grant_reclaim_load[b] && flush_q[reclaim_load[b].owner])
    `KSC_ASSERT(ClearWinsReserved,
                clr_reserved[b] && clr_req_i[b].valid && !wr_blocked_i[b] |=> clr_ready_o[b])
    `KSC_ASSERT_IF(ClearHeldWhileWaiting, clr_wait_q[b] || clr_ready_o[b], clr_req_i[b].valid)
    `KSC_ASSERT_IF(LoadHasPlace, load_take[b], load_count[b] < LdWrSlotW'(LdWrSlots))
    `KSC_ASSERT(HeldWithinSlots, load_count[b] <= LdWrSlotW'(LdWrSlots))
    `KSC_ASSERT(FreeAfterLeave, ld_wr_free_o[b] == $past(load_leave[b]))
    `KSC_ASSERT_IF(LeaveOnlyHead, load_leave[b], load_head[b].valid)
    `KSC_ASSERT_IF(DropOnlyFlushed, load_drop[b], !grant_load[b] && flush_q[load_head[b].owner])
    `KSC_ASSERT(LoadWriteIsHead,
                grant_load[b] |=> rf_wr_o[b].valid && (rf_wr_o[b].row == $past(load_head[b].row)))
  end

  // Check that each pool returns the credit of the kind of entry that drained
  for (genvar k = 0; k < NumPools; k++) begin : g_credit_check
    `KSC_ASSERT(CreditOfOneKind, $onehot0(
                {credit_q[k].ordinary, credit_q[k].reclaim, credit_q[k].drop}))
    `KSC_ASSERT(CreditKindOfEntry,
                pool_drain[k] || side_drain[k] |=> ((credit_q[k].reclaim || credit_q[k].drop) ==
                                                    retire_q[k].reclaimed) &&
                                                   (credit_q[k].ordinary == !retire_q[k].reclaimed))
    `KSC_ASSERT(CreditOnlyAfterDrain,
                (credit_q[k].ordinary || credit_q[k].reclaim || credit_q[k].drop) == $past(
                pool_drain[k] || side_drain[k]))
    `KSC_ASSERT(DropRetiresTrapped,
                pool_drain[k] && pick_drop[k] |=>
                (retire_q[k].cause == TRAP_KILLED) || (retire_q[k].cause == TRAP_FAULT))
    `KSC_ASSERT(SideDrainRetiresTrapped,
                side_drain[k] |=>
                retire_q[k].reclaimed && (retire_q[k].sig == '0) &&
                ((retire_q[k].cause == TRAP_KILLED) || (retire_q[k].cause == TRAP_FAULT)))
    `KSC_ASSERT(SideDrainNeverWrites, !(side_drain[k] && pool_drain[k]))
  end

endmodule
