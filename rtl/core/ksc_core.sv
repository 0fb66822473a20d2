// Kapok-SC shader sub-core top

module ksc_core
  import ksc_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Launch
  input  logic                                launch_valid_i,
  input  launch_t                             launch_i,
  output logic         [NumParts-1:0]         launch_ready_o,

  // Completion
  output logic                                done_valid_o,
  output done_t                               done_o,
  input  logic                                done_ready_i,

  // Instruction cache
  output logic                                icache_req_valid_o,
  output icache_req_t                         icache_req_o,
  input  logic                                icache_req_ready_i,
  input  logic                                icache_rsp_valid_i,
  input  icache_rsp_t                         icache_rsp_i,
  output logic                                icache_rsp_ready_o,
  input  logic                                icache_idle_i,

  // Memory
  output logic                                mem_req_valid_o,
  output mem_req_t                            mem_req_o,
  input  logic                                mem_req_ready_i,
  input  logic                                mem_rsp_valid_i,
  input  mem_rsp_t                            mem_rsp_i,
  output logic                                mem_rsp_ready_o,
  input  logic                                mem_idle_i,

  // Configuration
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic         [ApbAddrW-1:0]         paddr_i,
  input  logic         [ApbDataW-1:0]         pwdata_i,
  input  logic         [ApbStrbW-1:0]         pstrb_i,
  input  logic         [2:0]                  pprot_i,
  output logic         [ApbDataW-1:0]         prdata_o,
  output logic                                pready_o,
  output logic                                pslverr_o,

  // Faults
  output part_status_t [NumParts-1:0]         fault_status_o,
  output logic         [NumParts-1:0]         irq_o,

  // Retire trace
  output retire_t      [NumRetire-1:0]        retire_o
);

  // Reset release
  localparam int unsigned NumResets = 12;
  localparam int unsigned RstSafety = 0;
  localparam int unsigned RstSlot = 1;
  localparam int unsigned RstFetch = 2;
  localparam int unsigned RstScoreboard = 3;
  localparam int unsigned RstScheduler = 4;
  localparam int unsigned RstRegfile = 5;
  localparam int unsigned RstCollector = 6;
  localparam int unsigned RstDivergence = 7;
  localparam int unsigned RstInt = 8;
  localparam int unsigned RstFma = 9;
  localparam int unsigned RstMem = 10;
  localparam int unsigned RstWriteback = 11;

  logic                 rst_sync_n;
  logic [NumResets-1:0] rst_unit_n;

  ksc_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_sync_n)
  );

  // Release every unit through its own stage, so each reset net stays within one unit
  for (genvar r = 0; r < NumResets; r++) begin : g_reset
    ksc_reset_stage u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_i (rst_sync_n),
      .rst_no    (rst_unit_n[r])
    );
  end

  // Port handshakes before the reset gate
  logic [NumParts-1:0] launch_ready;
  logic                done_valid;
  logic                icache_req_valid;
  logic                icache_rsp_ready;
  logic                mem_req_valid;
  logic                mem_rsp_ready;
  logic                pready;

  // Configuration and partition control
  part_cfg_t    [NumParts-1:0]              part_cfg;
  core_cfg_t                                core_cfg;
  rf_inject_t                               rf_inject;
  mask_inject_t                             mask_inject;
  logic         [NumParts-1:0]              part_flush;
  logic         [NumParts-1:0]              part_resident;
  logic         [NumParts-1:0]              region_zeroed;
  logic         [NumParts-1:0]              part_busy;
  logic         [NumParts-1:0]              fetch_part_busy;
  logic         [NumParts-1:0]              cu_part_busy;
  logic         [NumParts-1:0]              wb_part_busy;
  logic         [NumParts-1:0]              mem_part_busy;
  fault_evt_t   [NumFaultSrc-1:0]           fault_evt;
  logic         [NumParts-1:0]              ecc_corrected;
  logic         [NumParts-1:0]              starve_wd;
  logic         [NumParts-1:0]              progress_wd;
  logic         [NumParts-1:0][BudgetW-1:0] issued;
  logic         [NumParts-1:0][BudgetW-1:0] reclaimed;
  logic         [NumParts-1:0][TagCountW-1:0] tags_held;

  // Warp state
  warp_init_t                               warp_init;
  slot_info_t   [NumSlots-1:0]              slot_info;
  block_table_t [NumSlots-1:0]              block_table;
  logic         [NumSlots-1:0]              warp_ready;
  logic         [NumSlots-1:0]              warp_exited;
  logic         [NumSlots-1:0]              fetch_busy;
  logic         [NumSlots-1:0]              store_pending;
  logic         [NumSlots-1:0]              trk_avail;
  logic         [NumParts-1:0][MemCreditW-1:0] mem_credit;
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
  logic                                     rf_inject_busy;

  // Execution
  pipe_req_t                                int_req;
  pipe_req_t                                fma_req;
  pipe_rsp_t                                int_rsp;
  pipe_rsp_t                                fma_rsp;
  logic                                     int_pool_credit;
  logic                                     fma_pool_credit;
  mem_in_t                                  mem_in;
  ctrl_in_t                                 ctrl_in;
  ld_wr_t                                   ld_wr;
  logic         [NumBanks-1:0]              ld_wr_free;
  ld_lend_t     [NumBanks-1:0]              ld_lend;
  sb_clr_t      [NumSbClr-1:0]              sb_clr;
  retire_t      [NumRetire-1:0]             retire;

  assign part_busy = fetch_part_busy | cu_part_busy | wb_part_busy | mem_part_busy;

  // Safety manager
  ksc_safety u_safety (
    .clk_i           (clk_i),
    .rst_ni          (rst_unit_n[RstSafety]),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready),
    .pslverr_o       (pslverr_o),
    .part_cfg_o      (part_cfg),
    .part_flush_o    (part_flush),
    .core_cfg_o      (core_cfg),
    .rf_inject_o     (rf_inject),
    .mask_inject_o   (mask_inject),
    .rf_init_done_i  (rf_init_done),
    .inject_busy_i   (rf_inject_busy),
    .part_resident_i (part_resident),
    .part_busy_i     (part_busy),
    .region_zeroed_i (region_zeroed),
    .fault_evt_i     (fault_evt),
    .ecc_corrected_i (ecc_corrected),
    .starve_wd_i     (starve_wd),
    .progress_wd_i   (progress_wd),
    .issued_i        (issued),
    .reclaimed_i     (reclaimed),
    .tags_held_i     (tags_held),
    .fault_status_o  (fault_status_o),
    .irq_o           (irq_o)
  );

  // Slot manager
  ksc_slot_manager u_slot_manager (
    .clk_i           (clk_i),
    .rst_ni          (rst_unit_n[RstSlot]),
    .launch_valid_i  (launch_valid_i),
    .launch_i        (launch_i),
    .launch_ready_o  (launch_ready),
    .region_zeroed_o (region_zeroed),
    .done_valid_o    (done_valid),
    .done_o          (done_o),
    .done_ready_i    (done_ready_i),
    .part_cfg_i      (part_cfg),
    .core_cfg_i      (core_cfg),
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
    .store_pending_i (store_pending),
    .bar_arrive_i    (bar_arrive),
    .bar_release_o   (bar_release),
    .part_resident_o (part_resident)
  );

  // Fetch and instruction buffer
  ksc_fetch u_fetch (
    .clk_i              (clk_i),
    .rst_ni             (rst_unit_n[RstFetch]),
    .icache_req_valid_o (icache_req_valid),
    .icache_req_o       (icache_req_o),
    .icache_req_ready_i (icache_req_ready_i),
    .icache_rsp_valid_i (icache_rsp_valid_i),
    .icache_rsp_i       (icache_rsp_i),
    .icache_rsp_ready_o (icache_rsp_ready),
    .icache_idle_i      (icache_idle_i),
    .warp_init_i        (warp_init),
    .slot_info_i        (slot_info),
    .warp_ready_i       (warp_ready),
    .rank_i             (rank),
    .age_older_i        (age_older),
    .issue_i            (issue),
    .ctrl_done_i        (ctrl_done),
    .part_flush_i       (part_flush),
    .head_valid_o       (head_valid),
    .head_o             (head),
    .head_next_o        (head_next),
    .head_after_pop_o   (head_after_pop),
    .fetch_busy_o       (fetch_busy),
    .part_busy_o        (fetch_part_busy)
  );

  // Scoreboard
  ksc_scoreboard u_scoreboard (
    .clk_i         (clk_i),
    .rst_ni        (rst_unit_n[RstScoreboard]),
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
    .part_cfg_i    (part_cfg),
    .slot_info_i   (slot_info),
    .warp_init_i   (warp_init),
    .warp_ready_i  (warp_ready),
    .head_valid_i  (head_valid),
    .head_i        (head),
    .hazard_free_i (hazard_free),
    .trk_avail_i   (trk_avail),
    .mem_credit_i  (mem_credit),
    .cu_busy_i     (cu_busy),
    .cu_part_i     (cu_part),
    .ctrl_done_i   (ctrl_done),
    .active_mask_i (active_mask),
    .retire_i      (retire),
    .issue_o       (issue),
    .rank_o        (rank),
    .age_older_o   (age_older),
    .starve_wd_o   (starve_wd),
    .progress_wd_o (progress_wd),
    .issued_o      (issued),
    .reclaimed_o   (reclaimed)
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
    .part_cfg_i      (part_cfg),
    .core_cfg_i      (core_cfg),
    .inject_i        (rf_inject),
    .inject_busy_o   (rf_inject_busy),
    .init_done_o     (rf_init_done),
    .rd_fault_o      (fault_evt[FaultSrcRfRead]),
    .scrub_fault_o   (fault_evt[FaultSrcRfScrub]),
    .verify_fault_o  (fault_evt[FaultSrcRfVerify]),
    .pred_fault_o    (fault_evt[FaultSrcPred]),
    .ecc_corrected_o (ecc_corrected)
  );

  // Operand collector
  ksc_collector u_collector (
    .clk_i             (clk_i),
    .rst_ni            (rst_unit_n[RstCollector]),
    .issue_i           (issue),
    .block_table_i     (block_table),
    .slot_info_i       (slot_info),
    .part_cfg_i        (part_cfg),
    .rank_i            (rank),
    .pred_rd_data_i    (pred_rd_data),
    .pred_rd_err_i     (pred_rd_err),
    .rf_rd_req_o       (rf_rd_req),
    .rf_rd_rsp_i       (rf_rd_rsp),
    .rf_rd_blocked_i   (rf_rd_blocked),
    .cu_busy_o         (cu_busy),
    .cu_part_o         (cu_part),
    .int_req_o         (int_req),
    .fma_req_o         (fma_req),
    .int_pool_credit_i (int_pool_credit),
    .fma_pool_credit_i (fma_pool_credit),
    .mem_in_o          (mem_in),
    .ctrl_in_o         (ctrl_in),
    .part_flush_i      (part_flush),
    .part_busy_o       (cu_part_busy),
    .region_fault_o    (fault_evt[FaultSrcRegion])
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
    .mask_inject_i (mask_inject),
    .part_flush_i  (part_flush),
    .exec_fault_o  (fault_evt[FaultSrcDivExec]),
    .fault_o       (fault_evt[FaultSrcDivMask+:NumParts])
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

  // Memory pipe
  ksc_mem_pipe u_mem_pipe (
    .clk_i           (clk_i),
    .rst_ni          (rst_unit_n[RstMem]),
    .mem_req_valid_o (mem_req_valid),
    .mem_req_o       (mem_req_o),
    .mem_req_ready_i (mem_req_ready_i),
    .mem_rsp_valid_i (mem_rsp_valid_i),
    .mem_rsp_i       (mem_rsp_i),
    .mem_rsp_ready_o (mem_rsp_ready),
    .mem_idle_i      (mem_idle_i),
    .part_cfg_i      (part_cfg),
    .rank_i          (rank),
    .slot_info_i     (slot_info),
    .issue_i         (issue),
    .trk_avail_o     (trk_avail),
    .store_pending_o (store_pending),
    .mem_in_i        (mem_in),
    .mem_credit_o    (mem_credit),
    .ld_wr_o         (ld_wr),
    .ld_wr_free_i    (ld_wr_free),
    .ld_lend_o       (ld_lend),
    .sb_clr_o        (sb_clr[SbClrMem]),
    .retire_o        (retire[RetireMem]),
    .part_flush_i    (part_flush),
    .part_busy_o     (mem_part_busy),
    .tags_held_o     (tags_held),
    .unowned_o       (fault_evt[FaultSrcMem])
  );

  // Writeback arbiter
  ksc_writeback u_writeback (
    .clk_i             (clk_i),
    .rst_ni            (rst_unit_n[RstWriteback]),
    .int_rsp_i         (int_rsp),
    .fma_rsp_i         (fma_rsp),
    .int_pool_credit_o (int_pool_credit),
    .fma_pool_credit_o (fma_pool_credit),
    .ld_wr_i           (ld_wr),
    .ld_wr_free_o      (ld_wr_free),
    .ld_lend_i         (ld_lend),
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
    .part_flush_i      (part_flush),
    .part_busy_o       (wb_part_busy)
  );

  // Hold every port idle while the unit behind it is in reset
  assign launch_ready_o = launch_ready & {NumParts{rst_unit_n[RstSlot]}};
  assign done_valid_o = done_valid & rst_unit_n[RstSlot];
  assign icache_req_valid_o = icache_req_valid & rst_unit_n[RstFetch];
  assign icache_rsp_ready_o = icache_rsp_ready & rst_unit_n[RstFetch];
  assign mem_req_valid_o = mem_req_valid & rst_unit_n[RstMem];
  assign mem_rsp_ready_o = mem_rsp_ready & rst_unit_n[RstMem];
  assign pready_o = pready & rst_unit_n[RstSafety];

  assign retire_o = retire;

endmodule
