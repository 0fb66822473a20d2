# Deliberate test bugs of the collector proofs

# Id, property meant to fail, proof folder, proof task, bounded task, file, whole line before,
# line after
MUTANTS = [
    ("FC1", "ReadInRegion", "collector_flow", "region", "region_bmc", "rtl/cu/ksc_collector.sv",
     "assign read_hold = killed_q | unit_flush_q | behind | fresh_bad;",
     "assign read_hold = killed_q | unit_flush_q | behind;"),
    ("FC2", "NoneLostWhenIdle", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "part_busy_o[ctrl_q.meta.part] = 1'b1;",
     "part_busy_o[ctrl_q.meta.part] = 1'b0;"),
    ("FC3", "IssueOrderInWarp", "collector", "order", "order_bmc", "rtl/cu/ksc_collector.sv",
     "assign read_hold = killed_q | unit_flush_q | behind | fresh_bad;",
     "assign read_hold = killed_q | unit_flush_q | fresh_bad;"),
    ("FC4", "RankInherited", "collector", "rank", "rank_bmc", "rtl/cu/ksc_cu_order.sv",
     "if ((same_warp[u][v] || same_mem[u][v]) && !info_i[v].meta.reclaimed) begin",
     "if ((same_warp[u][v] || same_mem[u][v]) && info_i[v].meta.reclaimed) begin"),
    ("FC5", "KilledWhenFlushed", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "if (flush_i[ctrl_q.meta.part] && (ctrl_q.meta.trap != TRAP_FAULT)) begin",
     "if (1'b0) begin"),
    ("FC6", "TrappedLeavesEmpty", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "mem_in_o.mask = (mem_meta.trap == TRAP_NONE) ? exec_i[mem_unit] : '0;",
     "mem_in_o.mask = exec_i[mem_unit];"),
    ("FC7", "LeaveOnlyInside", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "ctrl_in_o = ctrl_q;",
     "ctrl_in_o = ctrl_q; ctrl_in_o.meta.part = ctrl_q.meta.part + 1'b1;"),
    ("FC8", "DestInRegion", "collector_flow", "region", "region_bmc", "rtl/cu/ksc_cu_issue.sv",
     "fresh_fault_o[u] = fresh_o[u] && (region_bad_q || pred_rd_err_i);",
     "fresh_fault_o[u] = fresh_o[u] && pred_rd_err_i;"),
    ("FC9", "RegionFaultFollowsIssue", "collector_flow", "region", "region_bmc",
     "rtl/cu/ksc_cu_issue.sv",
     "valid: alloc_o && region_bad,",
     "valid: alloc_o && region_bad && (src_outside != '0),"),
]

# Name the proofs' plain assertions by the signal they check
FORMAL_NAMES = [
    ("leave_ok", "LeaveOnlyInside"),
    ("lost_ok", "NoneLostWhenIdle"),
    ("killed_ok", "KilledWhenFlushed"),
    ("trapped_ok", "TrappedLeavesEmpty"),
    ("read_owner_ok", "ReadInRegion"),
    ("held_ok", "HeldMatchesInside"),
    ("flush_copy_ok", "FlushCopiesAgree"),
    ("ctrl_slot_ok", "ControlFreesUnit"),
    ("halves_ok", "StagingHalvesPaired"),
    ("stage_killed_ok", "StagingHalfKilled"),
    ("stage_masked_ok", "StagingHalfMasked"),
    ("owner_ok", "OwnerMatchesUnit"),
    ("part_range_ok", "PartitionInRange"),
    ("age_ok", "AgeOrderTotal"),
    ("dest_ok", "DestInRegion"),
    ("half_one_ok", "DestInRegion"),
    ("read_ok", "ReadInRegion"),
    ("fault_ok", "RegionFaultFollowsIssue"),
    ("unit_rows_ok", "HeldRowsInRegion"),
    ("ctrl_dest_ok", "HeldRowsInRegion"),
    ("stage_dest_ok", "HeldRowsInRegion"),
    ("last_used_q", "RegionHeldInUse"),
]
ORDER_NAMES = [
    ("order_ok", "IssueOrderInWarp"),
    ("rank_ok", "RankInherited"),
    ("age_ok", "AgeIsIssueOrder"),
    ("owner_ok", "OwnerIsPartition"),
    ("key_ok", "KeysFollowRank"),
]
SOURCES = {
    "ksc_collector_flow_props.sv": ("collector_flow", FORMAL_NAMES),
    "ksc_collector_flow_formal.sv": ("collector_flow", FORMAL_NAMES),
    "ksc_collector_order_props.sv": ("collector", ORDER_NAMES),
}

SIM_TARGET = "formal-sim-cu"
SIM_SCOPE = r"u_(?:flow|order|ownership)_props"
