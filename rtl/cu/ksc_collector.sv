// Operand collector

`include "ksc_assert.svh"

module ksc_collector
  import ksc_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter  int unsigned Units = NumCu,
    parameter  int unsigned Parts = NumParts,
    localparam int unsigned AllUnits = Units + ReclaimUnits,
    localparam int unsigned UnitW = $clog2(AllUnits)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  issue_t                      issue_i,
    input  block_table_t [NumSlots-1:0] block_table_i,
    input  slot_info_t   [NumSlots-1:0] slot_info_i,
    input  part_cfg_t    [   Parts-1:0] part_cfg_i,
    input  rank_t                       rank_i,
    input  mask_t        [NumPreds-1:0] pred_rd_data_i,
    input  logic                        pred_rd_err_i,
    output rf_rd_req_t   [NumBanks-1:0] rf_rd_req_o,
    input  rf_rd_rsp_t   [NumBanks-1:0] rf_rd_rsp_i,
    input  logic         [NumBanks-1:0] rf_rd_blocked_i,
    output logic         [   Units-1:0] cu_busy_o,
    output part_t        [   Units-1:0] cu_part_o,
    output logic         [ReclaimUnits-1:0] cu_reclaim_busy_o,
    output pipe_req_t                   int_req_o,
    output pipe_req_t                   fma_req_o,
    output pipe_drop_t                  int_drop_o,
    output pipe_drop_t                  fma_drop_o,
    input  pool_credit_t                int_pool_credit_i,
    input  pool_credit_t                fma_pool_credit_i,
    output mem_in_t                     mem_in_o,
    output ctrl_in_t                    ctrl_in_o,
    input  logic         [   Parts-1:0] part_flush_i,
    output logic         [   Parts-1:0] part_busy_o,
    output fault_evt_t                  region_fault_o
);

  typedef logic [AllUnits-1:0] unit_set_t;
  typedef logic [AllUnits-1:0][AllUnits-1:0] unit_order_t;

  unit_set_t busy_q, busy_d;
  unit_set_t killed_q, killed_d;
  logic [AllUnits-1:0][GenW-1:0] gen_q, gen_d;
  trap_cause_e [AllUnits-1:0] trap_q, trap_d;
  unit_info_t [AllUnits-1:0] info_q;
  operands_t [AllUnits-1:0] need_q, need_d;
  operands_t [AllUnits-1:0] wait_q, wait_d;
  logic [AllUnits-1:0][NumOperands-1:0][BankW-1:0] bank_q;
  logic [AllUnits-1:0][NumOperands-1:0][RowW-1:0] row_q;
  warp_data_t [AllUnits-1:0][NumOperands-1:0] data_q;

  // Register the rank, the partition flush and the bank-blocked flags where they enter, so that no
  // path from another unit runs through the collector into a third. The blocked flags arrive a
  // cycle ahead and so cover the cycle in which they are used.
  rank_t rank_q;
  logic [Parts-1:0] flush_q;
  logic [NumBanks-1:0] blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q    <= '0;
      flush_q   <= '0;
      blocked_q <= '1;
    end else begin
      rank_q    <= rank_i;
      flush_q   <= part_flush_i;
      blocked_q <= rf_rd_blocked_i;
    end
  end

  // Allocate and translate
  logic alloc;
  logic [UnitW-1:0] alloc_unit;
  unit_info_t alloc_info;
  logic [NumOperands-1:0][BankW-1:0] alloc_bank;
  logic [NumOperands-1:0][RowW-1:0] alloc_row;
  operands_t alloc_need;
  trap_cause_e alloc_trap;
  logic alloc_killed;
  warp_data_t alloc_fill_b;
  unit_set_t fresh, fresh_bad, fresh_fault;
  mask_t [AllUnits-1:0] exec_q, pa_q, pb_q;

  ksc_cu_issue #(
      .Units(Units),
      .Parts(Parts)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue_i),
      .block_table_i (block_table_i),
      .slot_info_i   (slot_info_i),
      .part_cfg_i    (part_cfg_i),
      .pred_rd_data_i(pred_rd_data_i),
      .pred_rd_err_i (pred_rd_err_i),
      .flush_i       (flush_q),
      .busy_i        (busy_q),
      .alloc_o       (alloc),
      .alloc_unit_o  (alloc_unit),
      .alloc_info_o  (alloc_info),
      .alloc_bank_o  (alloc_bank),
      .alloc_row_o   (alloc_row),
      .alloc_need_o  (alloc_need),
      .alloc_trap_o  (alloc_trap),
      .alloc_killed_o(alloc_killed),
      .alloc_fill_b_o(alloc_fill_b),
      .fresh_o       (fresh),
      .fresh_bad_o   (fresh_bad),
      .fresh_fault_o (fresh_fault),
      .exec_o        (exec_q),
      .pa_o          (pa_q),
      .pb_o          (pb_q),
      .region_fault_o(region_fault_o)
  );

  // Keep the owner of every unit known from reset
  part_t [AllUnits-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else if (alloc) begin
      owner_q[alloc_unit] <= issue_i.part;
    end
  end

  // Store the instruction
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      info_q[alloc_unit] <= alloc_info;
      bank_q[alloc_unit] <= alloc_bank;
      row_q[alloc_unit]  <= alloc_row;
    end
  end

  // Give every unit its own registered copy of its partition's rank key and flush, so the
  // arbitration and the hand-off start from registers and not from a select by partition
  part_t [AllUnits-1:0] unit_part_d;
  logic [AllUnits-1:0] unit_reclaimed_d;
  key_t [AllUnits-1:0] key_q;
  unit_set_t unit_flush_q;

  always_comb begin
    for (int u = 0; u < AllUnits; u++) begin
      if (alloc && (alloc_unit == UnitW'(u))) begin
        unit_part_d[u] = issue_i.part;
        unit_reclaimed_d[u] = issue_i.reclaimed;
      end else begin
        unit_part_d[u] = owner_q[u];
        unit_reclaimed_d[u] = info_q[u].meta.reclaimed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      unit_flush_q <= '0;
    end else begin
      for (int u = 0; u < AllUnits; u++) begin
        key_q[u] <= rank_key(rank_i, unit_part_d[u], unit_reclaimed_d[u]);
        unit_flush_q[u] <= part_flush_i[unit_part_d[u]];
      end
    end
  end

  // Order units and lend in-budget keys
  unit_order_t older;
  unit_set_t   behind;
  unit_set_t   mem_behind;
  unit_order_t beats;

  ksc_cu_order #(
      .Units(AllUnits)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc),
      .alloc_unit_i(alloc_unit),
      .busy_i      (busy_q),
      .info_i      (info_q),
      .need_i      (need_q),
      .wait_i      (wait_q),
      .own_key_i   (key_q),
      .older_o     (older),
      .behind_o    (behind),
      .mem_behind_o(mem_behind),
      .beats_o     (beats)
  );

  // Arbitrate the bank reads
  unit_set_t read_hold;
  read_tag_t [NumBanks-1:0] granted;
  read_tag_t [NumBanks-1:0] returning;
  logic [NumBanks-1:0] read_hit;
  operands_t [AllUnits-1:0] fill_q;
  logic [AllUnits-1:0][NumOperands-1:0][BankW-1:0] fill_bank_q;

  assign read_hold = killed_q | unit_flush_q | behind | fresh_bad;

  ksc_cu_bank_read #(
      .Units(AllUnits)
  ) u_bank_read (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .busy_i     (busy_q),
      .hold_i     (read_hold),
      .blocked_i  (blocked_q),
      .part_i     (owner_q),
      .gen_i      (gen_q),
      .need_i     (need_q),
      .bank_i     (bank_q),
      .row_i      (row_q),
      .beats_i    (beats),
      .rf_rd_req_o(rf_rd_req_o),
      .granted_o  (granted),
      .returning_o(returning),
      .read_hit_o (read_hit),
      .fill_o     (fill_q),
      .fill_bank_o(fill_bank_q)
  );

  // Hand off units whose operands are in
  unit_set_t ready;
  unit_set_t released;
  unit_set_t mem_pick;
  logic [Parts-1:0] handoff_part_busy;

  always_comb begin
    for (int u = 0; u < AllUnits; u++) begin
      ready[u] = busy_q[u] && !fresh[u] && (need_q[u] == '0) && (wait_q[u] == '0) && !behind[u];
    end
  end

  ksc_cu_handoff #(
      .Units(AllUnits),
      .Parts(Parts)
  ) u_handoff (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rank_i           (rank_q),
      .flush_i          (flush_q),
      .ready_i          (ready),
      .mem_behind_i     (mem_behind),
      .beats_i          (beats),
      .info_i           (info_q),
      .killed_i         (killed_q | unit_flush_q),
      .trap_i           (trap_q),
      .exec_i           (exec_q),
      .pa_i             (pa_q),
      .pb_i             (pb_q),
      .data_i           (data_q),
      .released_o       (released),
      .mem_pick_o       (mem_pick),
      .int_req_o        (int_req_o),
      .fma_req_o        (fma_req_o),
      .int_drop_o       (int_drop_o),
      .fma_drop_o       (fma_drop_o),
      .int_pool_credit_i(int_pool_credit_i),
      .fma_pool_credit_i(fma_pool_credit_i),
      .mem_in_o         (mem_in_o),
      .ctrl_in_o        (ctrl_in_o),
      .part_busy_o      (handoff_part_busy)
  );

  // Update the unit state
  always_comb begin
    busy_d = busy_q;
    killed_d = killed_q;
    gen_d = gen_q;
    need_d = need_q;
    wait_d = wait_q;

    // Apply the late checks of the unit issued in the cycle before
    for (int u = 0; u < AllUnits; u++) begin
      trap_d[u] = (fresh_fault[u] && (trap_q[u] == TRAP_NONE)) ? TRAP_FAULT : trap_q[u];
    end

    // Release handed-off units
    busy_d = busy_q & ~released;

    // Mark units of a flushed partition and drop their unrequested reads
    for (int u = 0; u < AllUnits; u++) begin
      if (busy_q[u] && unit_flush_q[u]) begin
        killed_d[u] = 1'b1;
        need_d[u]   = '0;
      end
    end

    // Drop the reads of a unit that failed its region check
    for (int u = 0; u < AllUnits; u++) begin
      if (fresh_bad[u]) begin
        need_d[u] = '0;
      end
    end

    // Move granted operands to waiting
    // Unit numbers are decoded against every unit, because nine units leave codes that name none.
    for (int b = 0; b < NumBanks; b++) begin
      for (int u = 0; u < AllUnits; u++) begin
        if (granted[b].valid && (granted[b].unit == UnitIdW'(u))) begin
          need_d[u] &= ~granted[b].operands;
          wait_d[u] |= granted[b].operands;
        end
      end
    end

    // Complete returned operands
    // A bad read marks the unit even when it is already killed, because the instruction has read
    // the row and keeps the fault over the kill.
    for (int b = 0; b < NumBanks; b++) begin
      for (int u = 0; u < AllUnits; u++) begin
        if (read_hit[b] && (returning[b].unit == UnitIdW'(u))) begin
          wait_d[u] &= ~returning[b].operands;
          if (rf_rd_rsp_i[b].err_double) begin
            trap_d[u] = TRAP_FAULT;
          end
        end
      end
    end

    // Start a new instruction
    for (int u = 0; u < AllUnits; u++) begin
      if (alloc && (alloc_unit == UnitW'(u))) begin
        busy_d[u] = 1'b1;
        killed_d[u] = alloc_killed;
        gen_d[u] = gen_q[u] + 1'b1;
        trap_d[u] = alloc_trap;
        need_d[u] = alloc_need;
        wait_d[u] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      killed_q <= '0;
      gen_q <= '0;
      trap_q <= {AllUnits{TRAP_NONE}};
      need_q <= '0;
      wait_q <= '0;
    end else begin
      busy_q <= busy_d;
      killed_q <= killed_d;
      gen_q <= gen_d;
      trap_q <= trap_d;
      need_q <= need_d;
      wait_q <= wait_d;
    end
  end

  // Write operand slots from the immediate fill or a bank return
  // Returns for a killed unit are dropped.
  logic [AllUnits-1:0][NumOperands-1:0] data_we;
  warp_data_t [AllUnits-1:0][NumOperands-1:0] data_d;

  always_comb begin
    for (int u = 0; u < AllUnits; u++) begin
      for (int k = 0; k < NumOperands; k++) begin
        data_we[u][k] = 1'b0;
        data_d[u][k]  = '0;
        if (alloc && (alloc_unit == UnitW'(u))) begin
          data_we[u][k] = 1'b1;
          data_d[u][k]  = (k == OpB) ? alloc_fill_b : '0;
        end
        if (fill_q[u][k] && !killed_q[u]) begin
          data_we[u][k] = 1'b1;
          data_d[u][k]  = rf_rd_rsp_i[fill_bank_q[u][k]].data;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < AllUnits; u++) begin
      for (int k = 0; k < NumOperands; k++) begin
        if (data_we[u][k]) begin
          data_q[u][k] <= data_d[u][k];
        end
      end
    end
  end

  // Report status to the scheduler and the safety manager
  // The scheduler counts ordinary units only, and sees the reclaim units on their own port.
  assign cu_busy_o = busy_q[Units-1:0];
  assign cu_part_o = owner_q[Units-1:0];
  assign cu_reclaim_busy_o = busy_q[AllUnits-1:Units];

  always_comb begin
    part_busy_o = handoff_part_busy;
    for (int u = 0; u < AllUnits; u++) begin
      if (busy_q[u]) begin
        part_busy_o[info_q[u].meta.part] = 1'b1;
      end
    end
  end

  // Fields of the inputs that the collector does not use
  logic unused_inputs;

  always_comb begin
    unused_inputs = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      unused_inputs ^= rf_rd_rsp_i[b].err_single;
    end
  end

  // Find an older memory unit of the partition of each memory hand-off
  logic mem_passes_older;
  logic [UnitW-1:0] mem_unit;

  always_comb begin
    mem_passes_older = 1'b0;
    mem_unit = '0;
    for (int u = 0; u < AllUnits; u++) begin
      if (mem_pick[u]) begin
        mem_unit = UnitW'(u);
      end
    end
    for (int u = 0; u < AllUnits; u++) begin
      for (int v = 0; v < AllUnits; v++) begin
        if (mem_pick[u] && (v != u) && busy_q[v] && older[v][u] &&
            (info_q[v].pipe == PIPE_MEM) && (info_q[v].meta.part == info_q[u].meta.part)) begin
          mem_passes_older = 1'b1;
        end
      end
    end
  end

  `KSC_ASSERT_KNOWN(BusyKnown_A, busy_q)
  `KSC_ASSERT_KNOWN(OutValidKnown_A, {mem_in_o.valid, ctrl_in_o.valid, rf_rd_req_o[0].valid,
                                      rf_rd_req_o[1].valid, rf_rd_req_o[2].valid,
                                      rf_rd_req_o[3].valid})
  `KSC_ASSERT(ReleaseOnlyBusy_A, (released & ~busy_q) == '0)
  `KSC_ASSERT(FreshUnitHoldsOn_A, (released & fresh) == '0)
  `KSC_ASSERT_IF(MemInIssueOrder_A, mem_in_o.valid, !mem_passes_older)
  `KSC_ASSERT_IF(MemInPipeMem_A, mem_in_o.valid, info_q[mem_unit].pipe == PIPE_MEM)

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `KSC_ASSERT(NoReadOnBlockedBank_A, $past(rf_rd_blocked_i[b]) |-> !rf_rd_req_o[b].valid)
    `KSC_ASSERT(ReturnMatchesRead_A, rf_rd_rsp_i[b].valid == returning[b].valid)
  end

  for (genvar u = 0; u < AllUnits; u++) begin : g_unit_check
    `KSC_ASSERT(KilledRequestsNothing_A, killed_q[u] |-> need_q[u] == '0)
    `KSC_ASSERT(ReleaseWithoutReads_A, released[u] |-> wait_q[u] == '0)
    `KSC_ASSERT(PendingOnlyWhenBusy_A, !busy_q[u] |-> (need_q[u] == '0) && (wait_q[u] == '0))
    `KSC_ASSERT_IF(UnitFlushCopy_A, busy_q[u], unit_flush_q[u] == flush_q[info_q[u].meta.part])
    `KSC_ASSERT_IF(UnitKeyCopy_A, busy_q[u], key_q[u] == rank_key(
                   rank_q, info_q[u].meta.part, info_q[u].meta.reclaimed))
    `KSC_ASSERT_IF(UnitHoldsOwnClass_A, busy_q[u], info_q[u].meta.reclaimed == (u >= int'(Units)))
  end

  `KSC_COVER(
      ReadReturnsToKilledUnit_C,
      (read_hit & {NumBanks{1'b1}}) != '0 && killed_q[returning[0].unit] && returning[0].valid)
  `KSC_COVER(AllUnitsBusy_C, busy_q == '1)
  `KSC_COVER(ReclaimBesideFullUnits_C, cu_busy_o == '1 && cu_reclaim_busy_o != '0)
  `KSC_COVER(MemBackToBack_C, mem_in_o.valid && $past(mem_in_o.valid)
             && (mem_in_o.meta.part == $past(mem_in_o.meta.part)))

endmodule
