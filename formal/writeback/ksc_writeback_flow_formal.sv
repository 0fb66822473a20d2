// Writeback retire and register region proof

module ksc_writeback_flow_formal
  import ksc_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input part_cfg_t  [ NumParts-1:0] part_cfg_i,
    input pipe_rsp_t                  int_rsp_i,
    input pipe_rsp_t                  fma_rsp_i,
    input pipe_drop_t                 int_drop_i,
    input pipe_drop_t                 fma_drop_i,
    input ld_wr_t                     ld_wr_i,
    input ld_lend_t   [ NumBanks-1:0] ld_lend_i,
    input clr_req_t   [ NumBanks-1:0] clr_req_i,
    input logic       [ NumBanks-1:0] wr_blocked_i,
    input rank_t                      rank_i,
    input slot_info_t [ NumSlots-1:0] slot_info_i,
    input logic       [ NumParts-1:0] part_flush_i
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned RegionW = RowW + 1;
  localparam int unsigned Entries = PoolEntries + ReclaimPoolEntries + DropPoolEntries;
  localparam int unsigned EntryCountW = $clog2(PoolEntries + 1);
  localparam int unsigned ReclaimCountW = $clog2(ReclaimPoolEntries + 1);
  localparam int unsigned DropCountW = $clog2(DropPoolEntries + 1);

  pool_credit_t int_pool_credit, fma_pool_credit;
  logic [NumBanks-1:0] ld_wr_free;
  logic [NumBanks-1:0] ld_wr_reclaim_free;
  logic [NumBanks-1:0] clr_ready;
  rf_wr_t [NumBanks-1:0] rf_wr;
  pred_wr_t [NumPredWr-1:0] pred_wr;
  sb_clr_t int_sb_clr, fma_sb_clr;
  retire_t int_retire, fma_retire;
  logic [NumParts-1:0] part_busy;

  ksc_writeback u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .int_rsp_i        (int_rsp_i),
      .fma_rsp_i        (fma_rsp_i),
      .int_drop_i       (int_drop_i),
      .fma_drop_i       (fma_drop_i),
      .int_pool_credit_o(int_pool_credit),
      .fma_pool_credit_o(fma_pool_credit),
      .ld_wr_i          (ld_wr_i),
      .ld_wr_free_o     (ld_wr_free),
      .ld_wr_reclaim_free_o(ld_wr_reclaim_free),
      .ld_lend_i        (ld_lend_i),
      .clr_req_i        (clr_req_i),
      .clr_ready_o      (clr_ready),
      .wr_blocked_i     (wr_blocked_i),
      .rank_i           (rank_i),
      .slot_info_i      (slot_info_i),
      .rf_wr_o          (rf_wr),
      .pred_wr_o        (pred_wr),
      .int_sb_clr_o     (int_sb_clr),
      .fma_sb_clr_o     (fma_sb_clr),
      .int_retire_o     (int_retire),
      .fma_retire_o     (fma_retire),
      .part_flush_i     (part_flush_i),
      .part_busy_o      (part_busy)
  );

  ksc_writeback_flow_props u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .part_cfg_i       (part_cfg_i),
      .int_rsp_i        (int_rsp_i),
      .fma_rsp_i        (fma_rsp_i),
      .int_drop_i       (int_drop_i),
      .fma_drop_i       (fma_drop_i),
      .int_pool_credit_i(int_pool_credit),
      .fma_pool_credit_i(fma_pool_credit),
      .ld_wr_free_i     (ld_wr_free),
      .ld_wr_reclaim_free_i(ld_wr_reclaim_free),
      .clr_ready_i      (clr_ready),
      .rf_wr_i          (rf_wr),
      .pred_wr_i        (pred_wr),
      .int_sb_clr_i     (int_sb_clr),
      .fma_sb_clr_i     (fma_sb_clr),
      .int_retire_i     (int_retire),
      .fma_retire_i     (fma_retire),
      .part_flush_i     (part_flush_i),
      .part_busy_i      (part_busy)
  );

  function automatic logic in_region(input logic [RowW-1:0] row, input part_cfg_t cfg);
    return (RegionW'(row) >= {cfg.reg_base, 1'b0}) && (RegionW'(row) < {cfg.reg_limit, 1'b0});
  endfunction

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Follow each pipe as the collector drives it: entries held of each kind and the last half 0
  pipe_rsp_t [NumLanes-1:0] rsp;
  pipe_drop_t [NumLanes-1:0] drop;
  pool_credit_t [NumLanes-1:0] credit;
  logic [NumLanes-1:0][EntryCountW-1:0] held_q;
  logic [NumLanes-1:0][ReclaimCountW-1:0] reclaim_held_q;
  logic [NumLanes-1:0][DropCountW-1:0] drop_held_q;
  logic [NumLanes-1:0] open_q;
  meta_t [NumLanes-1:0] open_meta_q;

  assign rsp[0] = int_rsp_i;
  assign rsp[1] = fma_rsp_i;
  assign drop[0] = int_drop_i;
  assign drop[1] = fma_drop_i;
  assign credit[0] = int_pool_credit;
  assign credit[1] = fma_pool_credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      reclaim_held_q <= '0;
      drop_held_q <= '0;
      open_q <= '0;
      open_meta_q <= '0;
    end else begin
      for (int k = 0; k < NumLanes; k++) begin
        held_q[k] <= held_q[k] + EntryCountW'(rsp[k].valid && !rsp[k].half &&
                                              !rsp[k].meta.reclaimed)
                   - EntryCountW'(credit[k].ordinary);
        reclaim_held_q[k] <= reclaim_held_q[k] +
                             ReclaimCountW'(rsp[k].valid && !rsp[k].half && rsp[k].meta.reclaimed)
                             - ReclaimCountW'(credit[k].reclaim);
        drop_held_q[k] <= drop_held_q[k] + DropCountW'(drop[k].valid) - DropCountW'(credit[k].drop);
        open_q[k] <= rsp[k].valid && !rsp[k].half;
        open_meta_q[k] <= rsp[k].meta;
      end
    end
  end

  // Keep the memory pipe's credits: two ordinary places and one reclaim place per bank, one taken
  // per load write of that kind and one back per pulse
  logic [NumBanks-1:0][LdWrSlotW-1:0] ld_credit_q;
  logic [NumBanks-1:0] ld_reclaim_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_credit_q <= {NumBanks{LdWrSlotW'(LdWrSlots)}};
      ld_reclaim_credit_q <= '1;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        ld_credit_q[b] <= ld_credit_q[b] + LdWrSlotW'(ld_wr_free[b])
                        - LdWrSlotW'(ld_wr_i.valid && (ld_wr_i.bank == BankW'(b)) &&
                                     !ld_wr_i.own_reclaimed);
        ld_reclaim_credit_q[b] <= (ld_reclaim_credit_q[b] || ld_wr_reclaim_free[b]) &&
                                  !(ld_wr_i.valid && (ld_wr_i.bank == BankW'(b)) &&
                                    ld_wr_i.own_reclaimed);
      end
    end
  end

  // Remember each partition's region and whether it was in use
  logic [NumParts-1:0][BlockCountW-1:0] last_base_q, last_limit_q;
  logic [NumParts-1:0] last_used_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumParts; p++) begin
      last_base_q[p]  <= part_cfg_i[p].reg_base;
      last_limit_q[p] <= part_cfg_i[p].reg_limit;
      last_used_q[p]  <= part_busy[p] ||
                         (int_rsp_i.valid && (int_rsp_i.meta.part == part_t'(p))) ||
                         (fma_rsp_i.valid && (fma_rsp_i.meta.part == part_t'(p)));
    end
  end

  // Keep the pipe contract: half 1 right after half 0 with the same facts, half 0 only with a
  // credit, a clean register result only inside its region, and regions fixed while in use. Keep
  // the collector's drop contract: a drop only with its credit, of a killed or faulted reclaimed
  // instruction.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      for (int p = 0; p < NumParts; p++) begin
        if (last_used_q[p]) begin
          assume (part_cfg_i[p].reg_base == last_base_q[p]);
          assume (part_cfg_i[p].reg_limit == last_limit_q[p]);
        end
      end
    end
    if (ld_wr_i.valid && !ld_wr_i.own_reclaimed) begin
      assume (ld_credit_q[ld_wr_i.bank] != '0);
    end
    if (ld_wr_i.valid && ld_wr_i.own_reclaimed) begin
      assume (ld_reclaim_credit_q[ld_wr_i.bank]);
    end
    for (int k = 0; k < NumLanes; k++) begin
      if (open_q[k]) begin
        assume (rsp[k].valid && rsp[k].half && (rsp[k].meta == open_meta_q[k]));
      end else begin
        assume (!(rsp[k].valid && rsp[k].half));
      end
      if (rsp[k].valid && !rsp[k].half && !rsp[k].meta.reclaimed) begin
        assume (held_q[k] < EntryCountW'(PoolEntries));
      end
      if (rsp[k].valid && !rsp[k].half && rsp[k].meta.reclaimed) begin
        assume (reclaim_held_q[k] < ReclaimCountW'(ReclaimPoolEntries));
      end
      if (drop[k].valid) begin
        assume (drop_held_q[k] < DropCountW'(DropPoolEntries));
        assume (drop[k].meta.reclaimed);
        assume ((drop[k].meta.trap == TRAP_KILLED) || (drop[k].meta.trap == TRAP_FAULT));
      end
      if (rsp[k].valid && !rsp[k].half) begin
        if ((rsp[k].meta.trap == TRAP_NONE) && (rsp[k].meta.wr_kind == WR_REG)) begin
          assume (in_region(rsp[k].meta.dst_row, part_cfg_i[rsp[k].meta.part]));
        end
      end
    end
  end

  // Supporting invariants: entries held per pool and per partition, assembly and rows
  logic [NumLanes-1:0][Entries-1:0] used, full;
  meta_t [NumLanes-1:0][Entries-1:0] entry_meta;
  logic [NumLanes-1:0] fill_open;
  logic [NumLanes-1:0][$clog2(Entries)-1:0] fill_idx;

  assign used[0] = u_wb.g_pool[0].u_pool.used_q;
  assign used[1] = u_wb.g_pool[1].u_pool.used_q;
  assign full[0] = u_wb.g_pool[0].u_pool.full_q;
  assign full[1] = u_wb.g_pool[1].u_pool.full_q;
  assign fill_open[0] = u_wb.g_pool[0].u_pool.fill_open_q;
  assign fill_open[1] = u_wb.g_pool[1].u_pool.fill_open_q;
  assign fill_idx[0] = u_wb.g_pool[0].u_pool.fill_idx_q;
  assign fill_idx[1] = u_wb.g_pool[1].u_pool.fill_idx_q;

  for (genvar i = 0; i < Entries; i++) begin : g_meta
    assign entry_meta[0][i] = u_wb.g_pool[0].u_pool.entry_q[i].meta;
    assign entry_meta[1][i] = u_wb.g_pool[1].u_pool.entry_q[i].meta;
  end

  // Places held per bank and the positions of their head and tail
  localparam int unsigned CreditSumW = LdWrSlotW + 2;
  logic [NumBanks-1:0][LdWrSlots-1:0] load_held;
  logic [NumBanks-1:0] load_count_one;
  logic [NumBanks-1:0][$clog2(LdWrSlots)-1:0] load_head_idx, load_tail;

  logic [NumBanks-1:0] reclaim_held;

  for (genvar b = 0; b < NumBanks; b++) begin : g_place
    assign reclaim_held[b] = u_wb.g_load[b].u_queue.reclaim_held_q;
    assign load_held[b] = u_wb.g_load[b].u_queue.held_q;
    assign load_head_idx[b] = u_wb.g_load[b].u_queue.head_q;
    assign load_tail[b] = u_wb.g_load[b].u_queue.tail_q;
    assign load_count_one[b] = (u_wb.load_count[b] == LdWrSlotW'(1));
  end

  logic [Entries-1:0] ordinary_entry;
  logic [Entries-1:0] drop_entry;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      ordinary_entry[i] = (i < PoolEntries);
      drop_entry[i] = (i >= PoolEntries + ReclaimPoolEntries);
    end
  end

  logic [NumParts-1:0][3:0] used_by;
  logic [NumParts-1:0][3:0] faulted_by;
  retire_t [NumLanes-1:0] retire_held;
  logic [NumLanes-1:0][Entries-1:0] pick_sel;

  assign retire_held[0] = u_wb.retire_q[0];
  assign retire_held[1] = u_wb.retire_q[1];
  assign pick_sel[0] = u_wb.g_pool[0].u_pool.pick_sel_q;
  assign pick_sel[1] = u_wb.g_pool[1].u_pool.pick_sel_q;

  // Count each pool's drops of each partition, in the drop entry or with their credit on its way
  logic [NumLanes-1:0][NumParts-1:0][1:0] dropped_by;

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      for (int p = 0; p < NumParts; p++) begin
        dropped_by[k][p] = 2'(u_wb.credit_q[k].drop && (retire_held[k].part == part_t'(p)));
        for (int i = 0; i < Entries; i++) begin
          dropped_by[k][p] += 2'(used[k][i] && drop_entry[i] &&
                                 (entry_meta[k][i].part == part_t'(p)));
        end
      end
    end
  end

  // Check that a drop finds the drop entry free, and that the drop entry never takes a bank
  logic [NumLanes-1:0] drop_free_ok;
  logic [NumLanes-1:0] drop_no_bank_ok;

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      drop_free_ok[k] = !drop[k].valid || ((used[k] & drop_entry) != drop_entry);
      drop_no_bank_ok[k] = ((pick_sel[k] & drop_entry) == '0) ||
                           (!u_wb.pick_bank[k] && !u_wb.pick_writes[k]);
      for (int b = 0; b < NumBanks; b++) begin
        if (u_wb.grant_pool[b][k] && ((pick_sel[k] & drop_entry) != '0)) begin
          drop_no_bank_ok[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      used_by[p] = 4'(retire_held[0].valid && (retire_held[0].part == part_t'(p)))
                 + 4'(retire_held[1].valid && (retire_held[1].part == part_t'(p)));
      faulted_by[p] = '0;
      for (int k = 0; k < NumLanes; k++) begin
        faulted_by[p] += 4'(retire_held[k].valid && (retire_held[k].part == part_t'(p)) &&
                            (retire_held[k].cause == TRAP_FAULT));
        for (int i = 0; i < Entries; i++) begin
          used_by[p] += 4'(used[k][i] && (entry_meta[k][i].part == part_t'(p)));
          faulted_by[p] += 4'(used[k][i] && (entry_meta[k][i].part == part_t'(p)) &&
                              (entry_meta[k][i].trap == TRAP_FAULT));
        end
      end
    end
  end

  // Gather the supporting invariants in a few groups, so that a bounded run that keeps going past
  // a failure solves once per group and not once per entry
  logic pending_ok;
  logic [NumBanks-1:0] places_ok;
  logic [NumLanes-1:0] credits_ok;
  logic [NumLanes-1:0] entries_ok;
  logic [NumLanes-1:0] rows_ok;

  always_comb begin
    pending_ok = (used_by == u_props.pending_q) && (faulted_by == u_props.faults_q);
    for (int b = 0; b < NumBanks; b++) begin
      places_ok[b] = (ld_credit_q[b] <= LdWrSlotW'(LdWrSlots)) &&
                     (u_wb.load_count[b] <= LdWrSlotW'(LdWrSlots)) &&
                     (CreditSumW'(ld_credit_q[b]) + CreditSumW'(u_wb.load_count[b]) +
                      CreditSumW'(ld_wr_free[b]) == CreditSumW'(LdWrSlots)) &&
                     (load_count_one[b] ? (load_held[b] == (LdWrSlots'(1) << load_head_idx[b])) :
                                          ((load_held[b] == '0) || (load_held[b] == '1))) &&
                     ((load_tail[b] == load_head_idx[b]) == !load_count_one[b]) &&
                     (2'(ld_reclaim_credit_q[b]) + 2'(reclaim_held[b]) +
                      2'(ld_wr_reclaim_free[b]) == 2'd1) &&
                     (!reclaim_held[b] || u_wb.reclaim_load[b].own_reclaimed);
    end
    for (int k = 0; k < NumLanes; k++) begin
      credits_ok[k] = (held_q[k] == EntryCountW'($countones(used[k] & ordinary_entry)) +
                                    EntryCountW'(u_wb.credit_q[k].ordinary)) &&
                      (32'(reclaim_held_q[k]) ==
                       $countones(used[k] & ~ordinary_entry & ~drop_entry) +
                       32'(u_wb.credit_q[k].reclaim)) &&
                      (32'(drop_held_q[k]) ==
                       $countones(used[k] & drop_entry) + 32'(u_wb.credit_q[k].drop)) &&
                      ((u_wb.credit_q[k].ordinary || u_wb.credit_q[k].reclaim ||
                        u_wb.credit_q[k].drop) == retire_held[k].valid) &&
                      (!u_wb.credit_q[k].reclaim || retire_held[k].reclaimed) &&
                      (!u_wb.credit_q[k].drop || retire_held[k].reclaimed) &&
                      (!u_wb.credit_q[k].ordinary || !retire_held[k].reclaimed);
      for (int p = 0; p < NumParts; p++) begin
        if (2'(u_props.drops_q[k][p]) != dropped_by[k][p]) credits_ok[k] = 1'b0;
      end

      entries_ok[k] = ((pick_sel[k] & (pick_sel[k] - 1'b1)) == '0) &&
                      ((full[k] & ~used[k]) == '0) &&
                      (fill_open[k] == open_q[k]) &&
                      (!open_q[k] || (32'(fill_idx[k]) < PoolEntries + ReclaimPoolEntries)) &&
                      ((used[k] & ~full[k]) == (open_q[k] ? (Entries'(1) << fill_idx[k]) : '0)) &&
                      (!open_q[k] || (entry_meta[k][fill_idx[k]] == open_meta_q[k]));
      rows_ok[k] = 1'b1;
      for (int i = 0; i < Entries; i++) begin
        if (used[k][i] && (entry_meta[k][i].reclaimed != !ordinary_entry[i])) entries_ok[k] = 1'b0;
        if (used[k][i] && drop_entry[i] && (entry_meta[k][i].trap != TRAP_KILLED) &&
            (entry_meta[k][i].trap != TRAP_FAULT)) begin
          entries_ok[k] = 1'b0;
        end
        for (int j = 0; j < Entries; j++) begin
          if ((i != j) && used[k][i] && used[k][j] &&
              (u_wb.older_q[k*Entries+i][k*Entries+j] ==
               u_wb.older_q[k*Entries+j][k*Entries+i])) begin
            entries_ok[k] = 1'b0;
          end
        end
        if (used[k][i] && (entry_meta[k][i].trap == TRAP_NONE) &&
            (entry_meta[k][i].wr_kind == WR_REG) &&
            !in_region(entry_meta[k][i].dst_row, part_cfg_i[entry_meta[k][i].part])) begin
          rows_ok[k] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (drop_free_ok == '1);
      assert (drop_no_bank_ok == '1);
      assert (pending_ok);
      assert (places_ok == '1);
      assert (credits_ok == '1);
      assert (entries_ok == '1);
      assert (rows_ok == '1);
    end
  end

endmodule
