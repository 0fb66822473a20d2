// Collector hand-off property binding

bind ksc_collector ksc_collector_flow_props u_flow_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_i       (issue_i),
    .block_table_i (block_table_i),
    .part_cfg_i    (part_cfg_i),
    .part_flush_i  (part_flush_i),
    .rf_rd_req_i   (rf_rd_req_o),
    .int_req_i     (int_req_o),
    .fma_req_i     (fma_req_o),
    .mem_in_i      (mem_in_o),
    .ctrl_in_i     (ctrl_in_o),
    .part_busy_i   (part_busy_o),
    .region_fault_i(region_fault_o)
);
