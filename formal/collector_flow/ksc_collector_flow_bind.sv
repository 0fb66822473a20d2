// Collector hand-off property binding

bind ksc_collector ksc_collector_flow_props #(
    .Units(AllUnits),
    .Ordinary(Units),
    .Parts(Parts)
) u_flow_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .issue_i(issue_i),
    .block_table_i(block_table_i),
    .part_cfg_i(part_cfg_i),
    .part_flush_i(part_flush_i),
    .rf_rd_req_i(rf_rd_req_o),
    .int_req_i(int_req_o),
    .fma_req_i(fma_req_o),
    .int_drop_i(int_drop_o),
    .fma_drop_i(fma_drop_o),
    .mem_in_i(mem_in_o),
    .ctrl_in_i(ctrl_in_o),
    .part_busy_i(part_busy_o),
    .region_fault_i(region_fault_o),
    .busy_i(busy_q),
    .older_i(older),
    .killed_i(killed_q),
    .trap_i(trap_q),
    .info_i(info_q),
    .owner_i(owner_q),
    .need_i(need_q),
    .row_i(row_q),
    .fresh_bad_i(fresh_bad),
    .flush_q_i(flush_q),
    .rank_q_i(rank_q),
    .unit_flush_i(unit_flush_q),
    .ctrl_q_i(u_handoff.ctrl_q),
    .stage_valid_i({
      u_handoff.g_staging[1].u_staging.valid_q, u_handoff.g_staging[0].u_staging.valid_q
    }),
    .stage_meta_i({
      u_handoff.g_staging[1].u_staging.entry_q[2].meta,
      u_handoff.g_staging[1].u_staging.entry_q[1].meta,
      u_handoff.g_staging[1].u_staging.entry_q[0].meta,
      u_handoff.g_staging[0].u_staging.entry_q[2].meta,
      u_handoff.g_staging[0].u_staging.entry_q[1].meta,
      u_handoff.g_staging[0].u_staging.entry_q[0].meta
    }),
    .stage_second_i({
      u_handoff.g_staging[1].u_staging.second_q, u_handoff.g_staging[0].u_staging.second_q
    }),
    .stage_index_i({
      u_handoff.g_staging[1].u_staging.index_q, u_handoff.g_staging[0].u_staging.index_q
    }),
    .stage_push_i({
      u_handoff.g_staging[1].u_staging.push, u_handoff.g_staging[0].u_staging.push
    }),
    .stage_start_reclaim_i({
      u_handoff.g_staging[1].u_staging.start_reclaim,
      u_handoff.g_staging[0].u_staging.start_reclaim
    }),
    .stage_trap_i({
      u_handoff.g_staging[1].u_staging.trap_q, u_handoff.g_staging[0].u_staging.trap_q
    }),
    .stage_req_valid_i({
      u_handoff.g_staging[1].u_staging.req_valid_q, u_handoff.g_staging[0].u_staging.req_valid_q
    }),
    .stage_req_part_i({
      u_handoff.g_staging[1].u_staging.req_part_q, u_handoff.g_staging[0].u_staging.req_part_q
    }),
    .stage_req_i({u_handoff.g_staging[1].u_staging.req_q, u_handoff.g_staging[0].u_staging.req_q})
);
