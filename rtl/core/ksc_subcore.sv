// Kapok-SC sub-core: issue and execution

module ksc_subcore
  import ksc_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  rst_release_i,

  // Launch and completion
  input  logic                                  launch_valid_i,
  input  launch_t                               launch_i,
  output logic         [NumParts-1:0]           launch_ready_o,
  output logic                                  done_valid_o,
  output done_t                                 done_o,
  input  logic                                  done_ready_i,

  // Instruction cache
  output logic                                  icache_req_valid_o,
  output icache_req_t                           icache_req_o,
  input  logic                                  icache_req_ready_i,
  input  logic                                  icache_rsp_valid_i,
  input  icache_rsp_t                           icache_rsp_i,
  output logic                                  icache_rsp_ready_o,
  input  logic                                  icache_idle_i,

  // Retire trace
  output retire_t      [NumRetire-1:0]          retire_o,

  // Configuration and partition control
  input  part_cfg_t    [NumParts-1:0]           part_cfg_i,
  input  core_cfg_t                             core_cfg_i,
  input  rf_inject_t                            rf_inject_i,
  input  mask_inject_t                          mask_inject_i,
  input  logic         [NumParts-1:0]           part_flush_i,

  // Status toward the safety manager and the launch distributor
  output logic                                  rf_init_done_o,
  output logic                                  rf_inject_busy_o,
  output logic         [NumParts-1:0]           part_resident_o,
  output logic         [NumParts-1:0]           region_zeroed_o,
  output logic         [NumParts-1:0]           part_busy_o,
  output fault_evt_t   [NumFaultSrc-1:0]        fault_evt_o,
  output logic         [NumParts-1:0]           ecc_corrected_o,
  output logic         [NumParts-1:0]           starve_wd_o,
  output logic         [NumParts-1:0]           progress_wd_o,
  output logic         [NumParts-1:0][BudgetW-1:0] issued_o,
  output logic         [NumParts-1:0][BudgetW-1:0] reclaimed_o,
  output logic         [NumParts-1:0][SlotCountW-1:0] free_slots_o,

  // Memory pipe
  output rank_t                                 rank_o,
  output issue_t                                issue_o,
  output slot_info_t   [NumSlots-1:0]           slot_info_o,
  output mem_in_t                               mem_in_o,
  input  logic         [NumSlots-1:0]           trk_avail_i,
  input  logic         [NumSlots-1:0]           store_pending_i,
  input  logic         [NumParts-1:0][MemCreditW-1:0] mem_credit_i,
  input  ld_wr_t                                ld_wr_i,
  output logic         [NumBanks-1:0]           ld_wr_free_o,
  output logic         [NumBanks-1:0]           ld_wr_reclaim_free_o,
  input  ld_lend_t     [NumBanks-1:0]           ld_lend_i,
  input  sb_clr_t                               mem_sb_clr_i,
  input  retire_t                               mem_retire_i,

  // Resets of the units behind the launch, completion and I-cache ports
  output logic                                  slot_rst_no,
  output logic                                  fetch_rst_no
);

  // Reset release
  localparam int unsigned NumResets = 10;
  localparam int unsigned RstSlot = 0;
  localparam int unsigned RstFetch = 1;
  localparam int unsigned RstScoreboard = 2;
  localparam int unsigned RstScheduler = 3;
  localparam int unsigned RstRegfile = 4;
  localparam int unsigned RstCollector = 5;
  localparam int unsigned RstDivergence = 6;
  localparam int unsigned RstInt = 7;
  localparam int unsigned RstFma = 8;
  localparam int unsigned RstWriteback = 9;

  logic [NumResets-1:0] rst_unit_n;

  // Release every unit through its own stage, so each reset net stays within one unit
  for (genvar r = 0; r < NumResets; r++) begin : g_reset
    ksc_reset_stage u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_i (rst_release_i),
      .rst_no    (rst_unit_n[r])
    );
  end

  assign slot_rst_no = rst_unit_n[RstSlot];
  assign fetch_rst_no = rst_unit_n[RstFetch];

  // Partition activity
  logic         [NumParts-1:0]              fetch_part_busy;
  logic         [NumParts-1:0]              cu_part_busy;
  logic         [NumParts-1:0]              wb_part_busy;

  // Warp state
  warp_init_t                               warp_init;
  slot_info_t   [NumSlots-1:0]              slot_info;
  block_table_t [NumSlots-1:0]              block_table;
  logic         [NumSlots-1:0]              warp_ready;
  logic         [NumSlots-1:0]              warp_exited;
  logic         [NumSlots-1:0]              fetch_busy;
  mask_t        [NumSlots-1:0]              active_mask;
  bar_arrive_t                              bar_arrive;
  logic         [NumSlots-1:0]              bar_release;

  // Issue path
  logic         [NumSlots-1:0]              head_valid;
  dec_t         [NumSlots-1:0]              head;
  dec_t         [NumSlots-1:0]              head_next;
  dec_t         [NumSlots-1:0]              head_after_pop;
  logic         [NumSlots-1:0]              hazard_free;
  logic         [NumSlots-1:0][NumSlots-1:0] age_older;
  issue_t                                   issue;
  rank_t                                    rank;
  ctrl_done_t                               ctrl_done;
  logic         [NumCu-1:0]                 cu_busy;
  part_t        [NumCu-1:0]                 cu_part;
  logic                                     cu_reclaim_busy;

  // Register file traffic
  rf_rd_req_t   [NumBanks-1:0]              rf_rd_req;
  rf_rd_rsp_t   [NumBanks-1:0]              rf_rd_rsp;
  rf_wr_t       [NumBanks-1:0]              rf_wr;
  logic         [NumBanks-1:0]              rf_rd_blocked;
  logic         [NumBanks-1:0]              rf_wr_blocked;
  mask_t        [NumPreds-1:0]              pred_rd_data;
  logic                                     pred_rd_err;
  pred_wr_t     [NumPredWr-1:0]             pred_wr;
  clr_req_t     [NumBanks-1:0]              clr_req;
  logic         [NumBanks-1:0]              clr_ready;
  logic                                     rf_init_done;

  // Execution
  pipe_req_t                                int_req;
  pipe_req_t                                fma_req;
  pipe_drop_t                               int_drop;
  pipe_drop_t                               fma_drop;
  pipe_rsp_t                                int_rsp;
  pipe_rsp_t                                fma_rsp;
  pool_credit_t                             int_pool_credit;
  pool_credit_t                             fma_pool_credit;
  ctrl_in_t                                 ctrl_in;
  sb_clr_t      [NumSbClr-1:0]              sb_clr;
  retire_t      [NumRetire-1:0]             retire;

  // Memory pipe returns
  assign sb_clr[SbClrMem] = mem_sb_clr_i;
  assign retire[RetireMem] = mem_retire_i;

  // The memory pipe reports its own fault events
  assign fault_evt_o[FaultSrcMem] = '0;

  assign part_busy_o = fetch_part_busy | cu_part_busy | wb_part_busy;

  // Slot manager
  ksc_slot_manager u_slot_manager (
    .clk_i           (clk_i),
    .rst_ni          (rst_unit_n[RstSlot]),
    .launch_valid_i  (launch_valid_i),
    .launch_i        (launch_i),
    .launch_ready_o  (launch_ready_o),
    .region_zeroed_o (region_zeroed_o),
    .done_valid_o    (done_valid_o),
    .done_o          (done_o),
    .done_ready_i    (done_ready_i),
    .part_cfg_i      (part_cfg_i),
    .core_cfg_i      (core_cfg_i),
    .rf_init_done_i  (rf_init_done),
    .warp_init_o     (warp_init),
    .slot_info_o     (slot_info),
    .block_table_o   (block_table),
    .warp_ready_o    (warp_ready),
    .clr_req_o       (clr_req),
    .clr_ready_i     (clr_ready),
    .issue_i         (issue),
    .retire_i        (retire),
    .warp_exited_i   (warp_exited),
    .fetch_busy_i    (fetch_busy),
    .store_pending_i (store_pending_i),
    .bar_arrive_i    (bar_arrive),
    .bar_release_o   (bar_release),
    .part_resident_o (part_resident_o),
    .free_slots_o    (free_slots_o)
  );

  // Fetch and instruction buffer
  ksc_fetch u_fetch (
    .clk_i              (clk_i),
    .rst_ni             (rst_unit_n[RstFetch]),
    .icache_req_valid_o (icache_req_valid_o),
    .icache_req_o       (icache_req_o),
    .icache_req_ready_i (icache_req_ready_i),
    .icache_rsp_valid_i (icache_rsp_valid_i),
    .icache_rsp_i       (icache_rsp_i),
    .icache_rsp_ready_o (icache_rsp_ready_o),
    .icache_idle_i      (icache_idle_i),
    .warp_init_i        (warp_init),
    .slot_info_i        (slot_info),
    .warp_ready_i       (warp_ready),
    .rank_i             (rank),
    .age_older_i        (age_older),
    .issue_i            (issue),
    .ctrl_done_i        (ctrl_done),
    .part_flush_i       (part_flush_i),
    .head_valid_o       (head_valid),
    .head_o             (head),
    .head_next_o        (head_next),
    .head_after_pop_o   (head_after_pop),
    .fetch_busy_o       (fetch_busy),
    .part_busy_o        (fetch_part_busy)
  );

  // Scoreboard
  ksc_scoreboard u_scoreboard (
    .clk_i            (clk_i),
    .rst_ni           (rst_unit_n[RstScoreboard]),
    .issue_i          (issue),
    .clr_i            (sb_clr),
    .warp_init_i      (warp_init),
    .head_next_i      (head_next),
    .head_after_pop_i (head_after_pop),
    .hazard_free_o    (hazard_free)
  );

  // Scheduler
  ksc_scheduler u_scheduler (
    .clk_i         (clk_i),
    .rst_ni        (rst_unit_n[RstScheduler]),
    .part_cfg_i    (part_cfg_i),
    .slot_info_i   (slot_info),
    .warp_init_i   (warp_init),
    .warp_ready_i  (warp_ready),
    .head_valid_i  (head_valid),
    .head_i        (head),
    .hazard_free_i (hazard_free),
    .trk_avail_i   (trk_avail_i),
    .mem_credit_i  (mem_credit_i),
    .cu_busy_i     (cu_busy),
    .cu_part_i     (cu_part),
    .cu_reclaim_busy_i (cu_reclaim_busy),
    .ctrl_done_i   (ctrl_done),
    .active_mask_i (active_mask),
    .retire_i      (retire),
    .issue_o       (issue),
    .rank_o        (rank),
    .age_older_o   (age_older),
    .starve_wd_o   (starve_wd_o),
    .progress_wd_o (progress_wd_o),
    .issued_o      (issued_o),
    .reclaimed_o   (reclaimed_o)
  );

  // Register file
  ksc_regfile u_regfile (
    .clk_i           (clk_i),
    .rst_ni          (rst_unit_n[RstRegfile]),
    .rd_req_i        (rf_rd_req),
    .rd_rsp_o        (rf_rd_rsp),
    .wr_i            (rf_wr),
    .rd_blocked_o    (rf_rd_blocked),
    .wr_blocked_o    (rf_wr_blocked),
    .pred_rd_valid_i (issue.valid),
    .pred_rd_slot_i  (issue.slot),
    .pred_rd_data_o  (pred_rd_data),
    .pred_rd_err_o   (pred_rd_err),
    .pred_wr_i       (pred_wr),
    .warp_init_i     (warp_init),
    .part_cfg_i      (part_cfg_i),
    .core_cfg_i      (core_cfg_i),
    .inject_i        (rf_inject_i),
    .inject_busy_o   (rf_inject_busy_o),
    .init_done_o     (rf_init_done),
    .rd_fault_o      (fault_evt_o[FaultSrcRfRead]),
    .scrub_fault_o   (fault_evt_o[FaultSrcRfScrub]),
    .verify_fault_o  (fault_evt_o[FaultSrcRfVerify]),
    .pred_fault_o    (fault_evt_o[FaultSrcPred]),
    .ecc_corrected_o (ecc_corrected_o)
  );

  // Operand collector
  ksc_collector u_collector (
    .clk_i             (clk_i),
    .rst_ni            (rst_unit_n[RstCollector]),
    .issue_i           (issue),
    .block_table_i     (block_table),
    .slot_info_i       (slot_info),
    .part_cfg_i        (part_cfg_i),
    .rank_i            (rank),
    .pred_rd_data_i    (pred_rd_data),
    .pred_rd_err_i     (pred_rd_err),
    .rf_rd_req_o       (rf_rd_req),
    .rf_rd_rsp_i       (rf_rd_rsp),
    .rf_rd_blocked_i   (rf_rd_blocked),
    .cu_busy_o         (cu_busy),
    .cu_part_o         (cu_part),
    .cu_reclaim_busy_o (cu_reclaim_busy),
    .int_req_o         (int_req),
    .fma_req_o         (fma_req),
    .int_drop_o        (int_drop),
    .fma_drop_o        (fma_drop),
    .int_pool_credit_i (int_pool_credit),
    .fma_pool_credit_i (fma_pool_credit),
    .mem_in_o          (mem_in_o),
    .ctrl_in_o         (ctrl_in),
    .part_flush_i      (part_flush_i),
    .part_busy_o       (cu_part_busy),
    .region_fault_o    (fault_evt_o[FaultSrcRegion])
  );

  // Divergence unit
  ksc_divergence u_divergence (
    .clk_i         (clk_i),
    .rst_ni        (rst_unit_n[RstDivergence]),
    .warp_init_i   (warp_init),
    .slot_info_i   (slot_info),
    .rank_i        (rank),
    .ctrl_in_i     (ctrl_in),
    .ctrl_done_o   (ctrl_done),
    .retire_o      (retire[RetireCtrl]),
    .active_mask_o (active_mask),
    .warp_exited_o (warp_exited),
    .bar_arrive_o  (bar_arrive),
    .bar_release_i (bar_release),
    .mask_inject_i (mask_inject_i),
    .part_flush_i  (part_flush_i),
    .exec_fault_o  (fault_evt_o[FaultSrcDivExec]),
    .fault_o       (fault_evt_o[FaultSrcDivMask+:NumParts])
  );

  // INT32 pipe
  ksc_int_pipe u_int_pipe (
    .clk_i  (clk_i),
    .rst_ni (rst_unit_n[RstInt]),
    .req_i  (int_req),
    .rsp_o  (int_rsp)
  );

  // FP32 FMA pipe
  ksc_fma_pipe u_fma_pipe (
    .clk_i  (clk_i),
    .rst_ni (rst_unit_n[RstFma]),
    .req_i  (fma_req),
    .rsp_o  (fma_rsp)
  );

  // Writeback arbiter
  ksc_writeback u_writeback (
    .clk_i             (clk_i),
    .rst_ni            (rst_unit_n[RstWriteback]),
    .int_rsp_i         (int_rsp),
    .fma_rsp_i         (fma_rsp),
    .int_drop_i        (int_drop),
    .fma_drop_i        (fma_drop),
    .int_pool_credit_o (int_pool_credit),
    .fma_pool_credit_o (fma_pool_credit),
    .ld_wr_i           (ld_wr_i),
    .ld_wr_free_o      (ld_wr_free_o),
    .ld_wr_reclaim_free_o (ld_wr_reclaim_free_o),
    .ld_lend_i         (ld_lend_i),
    .clr_req_i         (clr_req),
    .clr_ready_o       (clr_ready),
    .wr_blocked_i      (rf_wr_blocked),
    .rank_i            (rank),
    .slot_info_i       (slot_info),
    .rf_wr_o           (rf_wr),
    .pred_wr_o         (pred_wr),
    .int_sb_clr_o      (sb_clr[SbClrInt]),
    .fma_sb_clr_o      (sb_clr[SbClrFma]),
    .int_retire_o      (retire[RetireInt]),
    .fma_retire_o      (retire[RetireFma]),
    .part_flush_i      (part_flush_i),
    .part_busy_o       (wb_part_busy)
  );

  assign rf_init_done_o = rf_init_done;
  assign rank_o = rank;
  assign issue_o = issue;
  assign slot_info_o = slot_info;
  assign retire_o = retire;

endmodule
