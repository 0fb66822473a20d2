// Collector hand-off and register region properties

module ksc_collector_flow_props
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter int unsigned Units = NumCu,
    parameter int unsigned Ordinary = Units,
    parameter int unsigned Parts = NumParts,
    localparam int unsigned StageCount = 2,
    localparam int unsigned StageDepth = 3,
    localparam int unsigned ReclaimPlace = StageDepth - 1,
    localparam int unsigned PlaceW = $clog2(StageDepth)
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input issue_t                                                   issue_i,
    input block_table_t [  NumSlots-1:0]                            block_table_i,
    input part_cfg_t    [     Parts-1:0]                            part_cfg_i,
    input logic         [     Parts-1:0]                            part_flush_i,
    input rf_rd_req_t   [  NumBanks-1:0]                            rf_rd_req_i,
    input pipe_req_t                                                int_req_i,
    input pipe_req_t                                                fma_req_i,
    input pipe_drop_t                                               int_drop_i,
    input pipe_drop_t                                               fma_drop_i,
    input mem_in_t                                                  mem_in_i,
    input ctrl_in_t                                                 ctrl_in_i,
    input logic         [     Parts-1:0]                            part_busy_i,
    input fault_evt_t                                               region_fault_i,
    // Unit state, for the supporting invariants
    input logic         [     Units-1:0]                            busy_i,
    input logic         [     Units-1:0][      Units-1:0]           older_i,
    input logic         [     Units-1:0]                            killed_i,
    input trap_cause_e  [     Units-1:0]                            trap_i,
    input unit_info_t   [     Units-1:0]                            info_i,
    input part_t        [     Units-1:0]                            owner_i,
    input operands_t    [     Units-1:0]                            need_i,
    input logic         [     Units-1:0][NumOperands-1:0][RowW-1:0] row_i,
    input logic         [     Units-1:0]                            fresh_bad_i,
    input logic         [     Parts-1:0]                            flush_q_i,
    input rank_t                                                    rank_q_i,
    input logic         [     Units-1:0]                            unit_flush_i,
    input ctrl_in_t                                                 ctrl_q_i,
    // Staging queue state, INT queue first, the reclaim place last in each
    input logic         [StageCount-1:0][ StageDepth-1:0]           stage_valid_i,
    input meta_t        [StageCount-1:0][ StageDepth-1:0]           stage_meta_i,
    input logic         [StageCount-1:0]                            stage_second_i,
    input logic         [StageCount-1:0][     PlaceW-1:0]           stage_index_i,
    input logic         [StageCount-1:0]                            stage_push_i,
    input logic         [StageCount-1:0]                            stage_start_reclaim_i,
    input trap_cause_e  [StageCount-1:0]                            stage_trap_i,
    input logic         [StageCount-1:0]                            stage_req_valid_i,
    input part_t        [StageCount-1:0]                            stage_req_part_i,
    input pipe_req_t    [StageCount-1:0]                            stage_req_i
);

  localparam int unsigned RouteCount = 6;
  localparam int unsigned CountW = 5;
  localparam int unsigned MaxInside = Units + StageCount * (StageDepth + 1);
  localparam int unsigned RegionW = RowW + 1;

  typedef logic [CountW-1:0] count_t;

  function automatic logic in_region(input logic [RowW-1:0] row, input part_cfg_t cfg);
    return (RegionW'(row) >= {cfg.reg_base, 1'b0}) && (RegionW'(row) < {cfg.reg_limit, 1'b0});
  endfunction

  // Translate a register of a slot to its row as the collector's guide gives it
  function automatic logic [RowW-1:0] row_of(input logic [RegIdxW-1:0] r, input block_table_t bt);
    return {bt[r[5:3]], r[2]};
  endfunction

  // Instructions that leave the collector this cycle, one per route, the drops last
  logic  [RouteCount-1:0] leave;
  meta_t [RouteCount-1:0] leave_meta;
  logic  [RouteCount-1:0] leave_masked;

  assign leave[0] = int_req_i.valid && !int_req_i.half;
  assign leave[1] = fma_req_i.valid && !fma_req_i.half;
  assign leave[2] = mem_in_i.valid;
  assign leave[3] = ctrl_in_i.valid;
  assign leave[4] = int_drop_i.valid;
  assign leave[5] = fma_drop_i.valid;
  assign leave_meta[0] = int_req_i.meta;
  assign leave_meta[1] = fma_req_i.meta;
  assign leave_meta[2] = mem_in_i.meta;
  assign leave_meta[3] = ctrl_in_i.meta;
  assign leave_meta[4] = int_drop_i.meta;
  assign leave_meta[5] = fma_drop_i.meta;
  assign leave_masked[0] = (int_req_i.mask == '0);
  assign leave_masked[1] = (fma_req_i.mask == '0);
  assign leave_masked[2] = (mem_in_i.mask == '0);
  assign leave_masked[3] = (ctrl_in_i.exec == '0);
  assign leave_masked[4] = 1'b1;
  assign leave_masked[5] = 1'b1;

  // Count the instructions of each partition between issue and hand-off
  count_t [Parts-1:0] inside_q, inside_d;
  count_t [Parts-1:0] leaving;

  always_comb begin
    for (int p = 0; p < Parts; p++) begin
      leaving[p] = '0;
      for (int r = 0; r < RouteCount; r++) begin
        leaving[p] += count_t'(leave[r] && (leave_meta[r].part == part_t'(p)));
      end
      inside_d[p] = inside_q[p] - leaving[p]
                  + count_t'(issue_i.valid && (issue_i.part == part_t'(p)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else begin
      inside_q <= inside_d;
    end
  end

  // Delay the flush as the collector sees it. A unit hands off with the flush of the last cycle,
  // and a staging queue's half or drop reaches its port one cycle after it was formed.
  logic [Parts-1:0] flush1_q, flush2_q;
  logic [RouteCount-1:0][Parts-1:0] route_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush1_q <= '0;
      flush2_q <= '0;
    end else begin
      flush1_q <= part_flush_i;
      flush2_q <= flush1_q;
    end
  end

  assign route_flush[0] = flush2_q;
  assign route_flush[1] = flush2_q;
  assign route_flush[2] = flush1_q;
  assign route_flush[3] = flush1_q;
  assign route_flush[4] = flush2_q;
  assign route_flush[5] = flush2_q;

  // Check each leaving instruction
  logic [RouteCount-1:0] killed_ok;
  logic [RouteCount-1:0] trapped_ok;
  logic [RouteCount-1:0] dest_ok;
  logic [Parts-1:0] leave_ok;
  logic [Parts-1:0] lost_ok;
  logic [NumBanks-1:0] read_ok;
  logic [NumBanks-1:0] read_owner_ok;
  logic half_one_ok;

  always_comb begin
    for (int r = 0; r < RouteCount; r++) begin
      killed_ok[r] = !leave[r] || !route_flush[r][leave_meta[r].part] ||
                     (leave_meta[r].trap == TRAP_KILLED) || (leave_meta[r].trap == TRAP_FAULT);
      trapped_ok[r] = !leave[r] || (leave_meta[r].trap == TRAP_NONE) || leave_masked[r];
      dest_ok[r] = !leave[r] || (leave_meta[r].trap != TRAP_NONE) ||
                   (leave_meta[r].wr_kind != WR_REG) ||
                   in_region(leave_meta[r].dst_row, part_cfg_i[leave_meta[r].part]);
    end
    for (int p = 0; p < Parts; p++) begin
      leave_ok[p] = (leaving[p] <= inside_q[p]) && (inside_q[p] <= count_t'(MaxInside));
      lost_ok[p]  = part_busy_i[p] || (inside_q[p] == '0);
    end
    for (int b = 0; b < NumBanks; b++) begin
      read_ok[b] = !rf_rd_req_i[b].valid ||
          in_region(rf_rd_req_i[b].row, part_cfg_i[rf_rd_req_i[b].part]);
      read_owner_ok[b] = !rf_rd_req_i[b].valid || (inside_q[rf_rd_req_i[b].part] != '0);
    end
    half_one_ok = 1'b1;
    if (int_req_i.valid && int_req_i.half && (int_req_i.meta.trap == TRAP_NONE) &&
        (int_req_i.meta.wr_kind == WR_REG) &&
        !in_region(
            int_req_i.meta.dst_row, part_cfg_i[int_req_i.meta.part]
        )) begin
      half_one_ok = 1'b0;
    end
    if (fma_req_i.valid && fma_req_i.half && (fma_req_i.meta.trap == TRAP_NONE) &&
        (fma_req_i.meta.wr_kind == WR_REG) &&
        !in_region(
            fma_req_i.meta.dst_row, part_cfg_i[fma_req_i.meta.part]
        )) begin
      half_one_ok = 1'b0;
    end
  end

  // Find an issue whose rows leave its partition's region
  logic [NumOperands-1:0] src_read;
  logic [NumOperands-1:0][RegIdxW-1:0] src_reg;
  logic issue_outside;

  assign src_read = {issue_i.inst.reads_c, issue_i.inst.reads_b, issue_i.inst.reads_a};
  assign src_reg  = {issue_i.inst.rc, issue_i.inst.rb, issue_i.inst.ra};

  always_comb begin
    issue_outside = (issue_i.inst.wr_kind == WR_REG) &&
        !in_region(row_of(issue_i.inst.rd, block_table_i[issue_i.slot]), part_cfg_i[issue_i.part]);
    for (int k = 0; k < NumOperands; k++) begin
      if (src_read[k] && !in_region(
              row_of(src_reg[k], block_table_i[issue_i.slot]), part_cfg_i[issue_i.part]
          )) begin
        issue_outside = 1'b1;
      end
    end
  end

  logic  fault_due_q;
  part_t fault_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_due_q  <= 1'b0;
      fault_part_q <= '0;
    end else begin
      fault_due_q  <= issue_i.valid && (issue_i.inst.trap == TRAP_NONE) && issue_outside;
      fault_part_q <= issue_i.part;
    end
  end

  logic fault_ok;

  assign fault_ok = (region_fault_i.valid == fault_due_q) &&
                    (!fault_due_q || ((region_fault_i.part == fault_part_q) &&
                                      (region_fault_i.fault == FAULT_REGION)));

  // Count what the units, the control register, the staging queues and the drop registers hold
  // per partition. A staging entry whose half 0 sits in the output register is counted there and
  // not twice.
  pipe_drop_t [StageCount-1:0] drop;

  assign drop[0] = int_drop_i;
  assign drop[1] = fma_drop_i;

  count_t [Parts-1:0] held;

  always_comb begin
    for (int p = 0; p < Parts; p++) begin
      held[p] = '0;
      for (int u = 0; u < Units; u++) begin
        held[p] += count_t'(busy_i[u] && (info_i[u].meta.part == part_t'(p)));
      end
      held[p] += count_t'(ctrl_q_i.valid && (ctrl_q_i.meta.part == part_t'(p)));
      for (int s = 0; s < StageCount; s++) begin
        held[p] += count_t'(stage_req_valid_i[s] && !stage_req_i[s].half &&
                            (stage_req_part_i[s] == part_t'(p)));
        held[p] += count_t'(drop[s].valid && (drop[s].meta.part == part_t'(p)));
        for (int e = 0; e < StageDepth; e++) begin
          held[p] += count_t'(stage_valid_i[s][e] &&
                              !(stage_second_i[s] && (stage_index_i[s] == PlaceW'(e))) &&
                              (stage_meta_i[s][e].part == part_t'(p)));
        end
      end
    end
  end

  // Check the supporting invariants of the hand-off count
  logic held_ok;
  logic owner_ok;
  logic part_range_ok;
  logic flush_copy_ok;
  logic ctrl_slot_ok;
  logic [StageCount-1:0] halves_ok;
  logic [StageCount-1:0] stage_killed_ok;
  logic [StageCount-1:0] stage_masked_ok;

  always_comb begin
    held_ok = (held == inside_q);
    owner_ok = 1'b1;
    part_range_ok = 1'b1;
    flush_copy_ok = (flush1_q == flush_q_i);
    for (int u = 0; u < Units; u++) begin
      if (busy_i[u]) begin
        if (owner_i[u] != info_i[u].meta.part) owner_ok = 1'b0;
        if (int'(info_i[u].meta.part) >= Parts) part_range_ok = 1'b0;
        else if (unit_flush_i[u] != flush_q_i[info_i[u].meta.part]) flush_copy_ok = 1'b0;
      end
    end
    if (ctrl_q_i.valid && (int'(ctrl_q_i.meta.part) >= Parts)) part_range_ok = 1'b0;
    ctrl_slot_ok = !ctrl_q_i.valid || (busy_i != '1);
    for (int s = 0; s < StageCount; s++) begin
      if (stage_req_valid_i[s] && (int'(stage_req_part_i[s]) >= Parts)) part_range_ok = 1'b0;
      if (drop[s].valid && (int'(drop[s].meta.part) >= Parts)) part_range_ok = 1'b0;
      for (int e = 0; e < StageDepth; e++) begin
        if (stage_valid_i[s][e] && (int'(stage_meta_i[s][e].part) >= Parts)) part_range_ok = 1'b0;
      end
      halves_ok[s] = (int'(stage_index_i[s]) < StageDepth) && (!stage_second_i[s] ||
                      (stage_valid_i[s][stage_index_i[s]] && stage_req_valid_i[s] &&
                       !stage_req_i[s].half &&
                       (stage_req_part_i[s] == stage_meta_i[s][stage_index_i[s]].part))) &&
                     (!(stage_req_valid_i[s] && !stage_req_i[s].half) || stage_second_i[s]);
      stage_killed_ok[s] = !(stage_req_valid_i[s] && !stage_req_i[s].half) ||
                           (int'(stage_req_part_i[s]) >= Parts) ||
                           !flush2_q[stage_req_part_i[s]] ||
                           (stage_req_i[s].meta.trap == TRAP_KILLED) ||
                           (stage_req_i[s].meta.trap == TRAP_FAULT);
      stage_masked_ok[s] = !stage_req_valid_i[s] || (stage_req_i[s].meta.trap == TRAP_NONE) ||
                           (stage_req_i[s].mask == '0);
    end
  end

  // Check that reclaimed instructions hold only reclaim units and reclaim places, and in-budget
  // ones only ordinary units and places
  logic class_ok;

  always_comb begin
    class_ok = 1'b1;
    for (int u = 0; u < Units; u++) begin
      if (busy_i[u] && (info_i[u].meta.reclaimed != (u >= int'(Ordinary)))) class_ok = 1'b0;
    end
    for (int s = 0; s < StageCount; s++) begin
      for (int e = 0; e < StageDepth; e++) begin
        if (stage_valid_i[s][e] && (stage_meta_i[s][e].reclaimed != (e == ReclaimPlace))) begin
          class_ok = 1'b0;
        end
      end
    end
  end

  // Check the start of a reclaim place. Out of budget it starts only with no ordinary entry held
  // or pushed, in budget again only past ordinary entries of worse-ranked partitions, and a
  // reclaimed half 0 never leaves for a partition that was flushed when it started.
  logic [StageCount-1:0] reclaim_alone_ok;
  logic [StageCount-1:0] reclaim_ranked_ok;
  logic [StageCount-1:0] reclaim_unflushed_ok;
  part_t [StageCount-1:0] reclaim_part;
  pipe_req_t [StageCount-1:0] sent;

  assign sent[0] = int_req_i;
  assign sent[1] = fma_req_i;

  always_comb begin
    for (int s = 0; s < StageCount; s++) begin
      reclaim_part[s] = stage_meta_i[s][ReclaimPlace].part;
      reclaim_alone_ok[s] = !stage_start_reclaim_i[s] || rank_q_i.in_budget[reclaim_part[s]] ||
                            ((stage_valid_i[s][ReclaimPlace-1:0] == '0) && !stage_push_i[s]);
      reclaim_ranked_ok[s] = 1'b1;
      for (int e = 0; e < ReclaimPlace; e++) begin
        if (stage_start_reclaim_i[s] && rank_q_i.in_budget[reclaim_part[s]] &&
            stage_valid_i[s][e] && (rank_key(rank_q_i, stage_meta_i[s][e].part, 1'b0) >=
                                    rank_key(rank_q_i, reclaim_part[s], 1'b0))) begin
          reclaim_ranked_ok[s] = 1'b0;
        end
      end
      reclaim_unflushed_ok[s] = !(sent[s].valid && !sent[s].half && sent[s].meta.reclaimed &&
                                  (int'(sent[s].meta.part) < Parts) &&
                                  flush2_q[sent[s].meta.part]);
    end
  end

  // Check that a drop is of a reclaimed instruction with a kill or a fault, whose partition was
  // flushed since it last held nothing, and that every killed unit saw such a flush
  logic [Parts-1:0] flush_seen_q;
  logic [StageCount-1:0] drop_ok;
  logic killed_seen_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_seen_q <= '0;
    end else begin
      for (int p = 0; p < Parts; p++) begin
        flush_seen_q[p] <= flush1_q[p] || (flush_seen_q[p] && (inside_d[p] != '0));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < StageCount; s++) begin
      drop_ok[s] = !drop[s].valid ||
                   (drop[s].meta.reclaimed && (int'(drop[s].meta.part) < Parts) &&
                    flush_seen_q[drop[s].meta.part] &&
                    ((drop[s].meta.trap == TRAP_KILLED) || (drop[s].meta.trap == TRAP_FAULT)));
    end
    killed_seen_ok = 1'b1;
    for (int u = 0; u < Units; u++) begin
      if (busy_i[u] && killed_i[u] && (int'(info_i[u].meta.part) < Parts) &&
          !flush_seen_q[info_i[u].meta.part]) begin
        killed_seen_ok = 1'b0;
      end
    end
  end

  // Check that the age order of the busy units is strict and total, so every route picks a unit
  logic age_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int u = 0; u < Units; u++) begin
      for (int v = 0; v < Units; v++) begin
        if ((u != v) && busy_i[u] && busy_i[v]) begin
          if (older_i[u][v] == older_i[v][u]) age_ok = 1'b0;
          for (int w = 0; w < Units; w++) begin
            if (busy_i[w] && older_i[u][v] && older_i[v][w] && !older_i[u][w]) age_ok = 1'b0;
          end
        end
      end
    end
  end

  // Check that every row a unit, the control register or a staging entry still holds lies in
  // the region of its partition
  logic [Units-1:0] unit_rows_ok;
  logic ctrl_dest_ok;
  logic [StageCount-1:0] stage_dest_ok;

  function automatic logic writes_inside(input logic valid, input trap_cause_e trap,
                                         input meta_t meta, input part_cfg_t [Parts-1:0] cfg);
    return !valid || (trap != TRAP_NONE) || (meta.wr_kind != WR_REG) ||
        in_region(meta.dst_row, cfg[meta.part]);
  endfunction

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      unit_rows_ok[u] = writes_inside(busy_i[u] && !killed_i[u] && !fresh_bad_i[u], trap_i[u],
                                      info_i[u].meta, part_cfg_i);
      for (int k = 0; k < NumOperands; k++) begin
        if (busy_i[u] && need_i[u][k] && !fresh_bad_i[u] && !in_region(
                row_i[u][k], part_cfg_i[info_i[u].meta.part]
            )) begin
          unit_rows_ok[u] = 1'b0;
        end
      end
    end
    ctrl_dest_ok = writes_inside(ctrl_q_i.valid, ctrl_q_i.meta.trap, ctrl_q_i.meta, part_cfg_i);
    for (int s = 0; s < StageCount; s++) begin
      stage_dest_ok[s] = writes_inside(stage_req_valid_i[s], stage_req_i[s].meta.trap,
                                       stage_req_i[s].meta, part_cfg_i) && writes_inside(
          stage_second_i[s], stage_trap_i[s], stage_meta_i[s][stage_index_i[s]], part_cfg_i);
      for (int e = 0; e < StageDepth; e++) begin
        if (!writes_inside(
                stage_valid_i[s][e], stage_meta_i[s][e].trap, stage_meta_i[s][e], part_cfg_i
            )) begin
          stage_dest_ok[s] = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // The proof takes the hand-off and the region properties as two tasks
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FLOW_REGION
      assert (leave_ok == '1);
      assert (lost_ok == '1);
      assert (killed_ok == '1);
      assert (trapped_ok == '1);
      assert (read_owner_ok == '1);
      assert (held_ok);
      assert (flush_copy_ok);
      assert (ctrl_slot_ok);
      assert (halves_ok == '1);
      assert (stage_killed_ok == '1);
      assert (stage_masked_ok == '1);
      assert (reclaim_unflushed_ok == '1);
      assert (drop_ok == '1);
      assert (killed_seen_ok);
`endif
      assert (owner_ok);
      assert (part_range_ok);
      assert (age_ok);
      assert (class_ok);
      assert (reclaim_alone_ok == '1);
      assert (reclaim_ranked_ok == '1);
`ifndef FLOW_HANDOFF
      assert (dest_ok == '1);
      assert (half_one_ok);
      assert (read_ok == '1);
      assert (fault_ok);
      assert (unit_rows_ok == '1);
      assert (ctrl_dest_ok);
      assert (stage_dest_ok == '1);
      assert (halves_ok == '1);
`endif
    end
  end
`else
  LeaveOnlyInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_ok == '1);
  NoneLostWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_ok == '1);
  KilledWhenFlushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) killed_ok == '1);
  TrappedLeavesEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trapped_ok == '1);
  DestInRegion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dest_ok == '1) && half_one_ok);
  ReadInRegion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_ok == '1) && (read_owner_ok == '1));
  RegionFaultFollowsIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i.valid && (issue_i.inst.trap == TRAP_NONE) && issue_outside |=>
      region_fault_i.valid && (region_fault_i.part == $past(
      issue_i.part
  )) && (region_fault_i.fault == FAULT_REGION));
  HeldMatchesInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_ok);
  OwnerMatchesUnit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_ok);
  AgeOrderTotal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_ok);
  PartitionInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_range_ok);
  FlushCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_copy_ok);
  ControlFreesUnit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_slot_ok);
  StagingHalvesPaired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halves_ok == '1);
  StagingHalfKilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_killed_ok == '1);
  StagingHalfMasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_masked_ok == '1);
  HeldRowsInRegion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (unit_rows_ok == '1) && ctrl_dest_ok && (stage_dest_ok == '1));
  HeldInOwnClass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) class_ok);
  ReclaimStartsAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_alone_ok == '1);
  ReclaimAgainRanked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_ranked_ok == '1);
  ReclaimNeverFlushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_unflushed_ok == '1);
  DropOnlyKilledReclaimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_ok == '1);
  KilledUnitSawFlush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) killed_seen_ok);
  NoRegionFaultOtherwise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_i.valid && (issue_i.inst.trap == TRAP_NONE) && issue_outside) |=>
      !region_fault_i.valid);
`endif

endmodule
