// Writeback retire property binding for the unit testbench, which has no partition regions

bind ksc_writeback ksc_writeback_flow_props #(
    .CheckRegion(1'b0)
) u_flow_props (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .part_cfg_i          ('0),
    .int_rsp_i           (int_rsp_i),
    .fma_rsp_i           (fma_rsp_i),
    .int_drop_i          (int_drop_i),
    .fma_drop_i          (fma_drop_i),
    .int_pool_credit_i   (int_pool_credit_o),
    .fma_pool_credit_i   (fma_pool_credit_o),
    .ld_wr_free_i        (ld_wr_free_o),
    .ld_wr_reclaim_free_i(ld_wr_reclaim_free_o),
    .clr_ready_i         (clr_ready_o),
    .rf_wr_i             (rf_wr_o),
    .pred_wr_i           (pred_wr_o),
    .int_sb_clr_i        (int_sb_clr_o),
    .fma_sb_clr_i        (fma_sb_clr_o),
    .int_retire_i        (int_retire_o),
    .fma_retire_i        (fma_retire_o),
    .part_flush_i        (part_flush_i),
    .part_busy_i         (part_busy_o)
);
