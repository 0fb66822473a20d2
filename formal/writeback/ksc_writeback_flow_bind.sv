// Writeback retire property binding, with the sub-core's partition configuration

bind ksc_subcore ksc_writeback_flow_props u_writeback_flow_props (
    .clk_i               (clk_i),
    .rst_ni              (u_writeback.rst_ni),
    .part_cfg_i          (part_cfg_i),
    .int_rsp_i           (u_writeback.int_rsp_i),
    .fma_rsp_i           (u_writeback.fma_rsp_i),
    .int_drop_i          (u_writeback.int_drop_i),
    .fma_drop_i          (u_writeback.fma_drop_i),
    .int_pool_credit_i   (u_writeback.int_pool_credit_o),
    .fma_pool_credit_i   (u_writeback.fma_pool_credit_o),
    .ld_wr_free_i        (u_writeback.ld_wr_free_o),
    .ld_wr_reclaim_free_i(u_writeback.ld_wr_reclaim_free_o),
    .clr_ready_i         (u_writeback.clr_ready_o),
    .rf_wr_i             (u_writeback.rf_wr_o),
    .pred_wr_i           (u_writeback.pred_wr_o),
    .int_sb_clr_i        (u_writeback.int_sb_clr_o),
    .fma_sb_clr_i        (u_writeback.fma_sb_clr_o),
    .int_retire_i        (u_writeback.int_retire_o),
    .fma_retire_i        (u_writeback.fma_retire_o),
    .part_flush_i        (u_writeback.part_flush_i),
    .part_busy_i         (u_writeback.part_busy_o)
);
