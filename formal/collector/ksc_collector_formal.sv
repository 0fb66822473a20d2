// Collector ownership proof

module ksc_collector_formal
  import ksc_pkg::*;
#(
    parameter int unsigned Units = NumCu,
    parameter int unsigned Parts = NumParts
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input issue_t                      issue_i,
    input block_table_t [NumSlots-1:0] block_table_i,
    input slot_info_t   [NumSlots-1:0] slot_info_i,
    input part_cfg_t    [   Parts-1:0] part_cfg_i,
    input rank_t                       rank_i,
    input mask_t        [NumPreds-1:0] pred_rd_data_i,
    input logic                        pred_rd_err_i,
    input rf_rd_rsp_t   [NumBanks-1:0] rf_rd_rsp_i,
    input logic         [NumBanks-1:0] rf_rd_blocked_i,
    input pool_credit_t                int_pool_credit_i,
    input pool_credit_t                fma_pool_credit_i,
    input logic         [   Parts-1:0] part_flush_i
);

  rf_rd_req_t [NumBanks-1:0] rf_rd_req;
  logic [Units-1:0] cu_busy;
  part_t [Units-1:0] cu_part;
  logic [ReclaimUnits-1:0] cu_reclaim_busy;
  pipe_req_t int_req, fma_req;
  pipe_drop_t int_drop, fma_drop;
  mem_in_t mem_in;
  ctrl_in_t ctrl_in;
  logic [Parts-1:0] part_busy;
  fault_evt_t region_fault;

  ksc_collector #(
      .Units(Units),
      .Parts(Parts)
  ) u_cu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_i          (issue_i),
      .block_table_i    (block_table_i),
      .slot_info_i      (slot_info_i),
      .part_cfg_i       (part_cfg_i),
      .rank_i           (rank_i),
      .pred_rd_data_i   (pred_rd_data_i),
      .pred_rd_err_i    (pred_rd_err_i),
      .rf_rd_req_o      (rf_rd_req),
      .rf_rd_rsp_i      (rf_rd_rsp_i),
      .rf_rd_blocked_i  (rf_rd_blocked_i),
      .cu_busy_o        (cu_busy),
      .cu_part_o        (cu_part),
      .cu_reclaim_busy_o(cu_reclaim_busy),
      .int_req_o        (int_req),
      .fma_req_o        (fma_req),
      .int_drop_o       (int_drop),
      .fma_drop_o       (fma_drop),
      .int_pool_credit_i(int_pool_credit_i),
      .fma_pool_credit_i(fma_pool_credit_i),
      .mem_in_o         (mem_in),
      .ctrl_in_o        (ctrl_in),
      .part_flush_i     (part_flush_i),
      .part_busy_o      (part_busy),
      .region_fault_o   (region_fault)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Issue only while a unit of the issue's class is free, as the scheduler does
  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (issue_i.valid && !issue_i.reclaimed) assume (!(&cu_busy));
    if (issue_i.valid && issue_i.reclaimed) assume (!(&cu_reclaim_busy));
    assume (int'(issue_i.part) < Parts);
  end

endmodule
