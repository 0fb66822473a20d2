// Kapok-SC shader core

module ksc_core
  import ksc_pkg::*;
#(
  parameter int unsigned SubCores = 2
) (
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

  // Instruction cache, one port per sub-core
  output logic         [SubCores-1:0]         icache_req_valid_o,
  output icache_req_t  [SubCores-1:0]         icache_req_o,
  input  logic         [SubCores-1:0]         icache_req_ready_i,
  input  logic         [SubCores-1:0]         icache_rsp_valid_i,
  input  icache_rsp_t  [SubCores-1:0]         icache_rsp_i,
  output logic         [SubCores-1:0]         icache_rsp_ready_o,
  input  logic         [SubCores-1:0]         icache_idle_i,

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

  // Retire trace, one set of lanes per sub-core
  output retire_t      [SubCores-1:0][NumRetire-1:0] retire_o
);

  if ((SubCores < 1) || (SubCores > MaxSubCores)) begin : g_bad_subcores
    $error("ksc_core: SubCores must be 1 or 2");
  end

  // Reset release of the shared units
  localparam int unsigned NumResets = 2;
  localparam int unsigned RstSafety = 0;
  localparam int unsigned RstMem = 1;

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
  logic                mem_req_valid;
  logic                mem_rsp_ready;
  logic                pready;

  // Configuration and partition control
  part_cfg_t    [NumParts-1:0]                part_cfg;
  core_cfg_t    [SubCores-1:0]                core_cfg;
  rf_inject_t   [SubCores-1:0]                rf_inject;
  mask_inject_t [SubCores-1:0]                mask_inject;
  logic         [NumParts-1:0]                part_flush;
  logic         [NumParts-1:0]                part_resident;
  logic         [NumParts-1:0]                dist_resident;
  logic         [NumParts-1:0]                part_busy;
  logic         [NumParts-1:0]                mem_part_busy;
  logic         [NumParts-1:0][TagCountW-1:0] tags_held;
  fault_evt_t                                 mem_unowned;

  // Status of each sub-core
  logic         [SubCores-1:0]                            rf_init_done;
  logic         [SubCores-1:0]                            rf_inject_busy;
  logic         [SubCores-1:0][NumParts-1:0]              sc_resident;
  logic         [SubCores-1:0][NumParts-1:0]              region_zeroed;
  logic         [SubCores-1:0][NumParts-1:0]              sc_part_busy;
  fault_evt_t   [SubCores-1:0][NumFaultSrc-1:0]           sc_fault_evt;
  fault_evt_t   [SubCores-1:0][NumFaultSrc-1:0]           fault_evt;
  logic         [SubCores-1:0][NumParts-1:0]              ecc_corrected;
  logic         [SubCores-1:0][NumParts-1:0]              starve_wd;
  logic         [SubCores-1:0][NumParts-1:0]              progress_wd;
  logic         [SubCores-1:0][NumParts-1:0][BudgetW-1:0] issued;
  logic         [SubCores-1:0][NumParts-1:0][BudgetW-1:0] reclaimed;
  logic         [SubCores-1:0][NumParts-1:0][SlotCountW-1:0] free_slots;

  // Launch and completion of each sub-core, its outputs after their reset gate
  logic         [SubCores-1:0]                sc_launch_valid;
  launch_t      [SubCores-1:0]                sc_launch;
  logic         [SubCores-1:0][NumParts-1:0]  sc_launch_ready;
  logic         [SubCores-1:0]                sc_done_valid;
  done_t        [SubCores-1:0]                sc_done;
  logic         [SubCores-1:0]                sc_done_ready;
  logic         [SubCores-1:0]                slot_rst_n;
  logic         [SubCores-1:0]                fetch_rst_n;

  // Memory pipe traffic of each sub-core
  rank_t        [SubCores-1:0]                            rank;
  issue_t       [SubCores-1:0]                            issue;
  slot_info_t   [SubCores-1:0][NumSlots-1:0]              slot_info;
  mem_in_t      [SubCores-1:0]                            mem_in;
  logic         [SubCores-1:0][NumSlots-1:0]              trk_avail;
  logic         [SubCores-1:0][NumSlots-1:0]              store_pending;
  logic         [SubCores-1:0][NumParts-1:0][MemCreditW-1:0] mem_credit;
  ld_wr_t       [SubCores-1:0]                            ld_wr;
  logic         [SubCores-1:0][NumBanks-1:0]              ld_wr_free;
  logic         [SubCores-1:0][NumBanks-1:0]              ld_wr_reclaim_free;
  ld_lend_t     [SubCores-1:0][NumBanks-1:0]              ld_lend;
  sb_clr_t      [SubCores-1:0]                            mem_sb_clr;
  retire_t      [SubCores-1:0]                            mem_retire;

  // Combine partition activity over the sub-cores and the shared units
  always_comb begin
    part_resident = dist_resident;
    part_busy = mem_part_busy;
    for (int s = 0; s < SubCores; s++) begin
      part_resident |= sc_resident[s];
      part_busy |= sc_part_busy[s];
    end
  end

  // Report an unowned memory response as a fault of sub-core 0
  always_comb begin
    fault_evt = sc_fault_evt;
    fault_evt[0][FaultSrcMem] = mem_unowned;
  end

  // Safety manager
  ksc_safety #(
    .SubCores (SubCores)
  ) u_safety (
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

  // Sub-cores
  for (genvar s = 0; s < SubCores; s++) begin : g_subcore
    logic [NumParts-1:0] launch_ready_raw;
    logic                done_valid_raw;
    logic                icache_req_valid_raw;
    logic                icache_rsp_ready_raw;

    ksc_subcore u_subcore (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rst_release_i      (rst_sync_n),
      .launch_valid_i     (sc_launch_valid[s]),
      .launch_i           (sc_launch[s]),
      .launch_ready_o     (launch_ready_raw),
      .done_valid_o       (done_valid_raw),
      .done_o             (sc_done[s]),
      .done_ready_i       (sc_done_ready[s]),
      .icache_req_valid_o (icache_req_valid_raw),
      .icache_req_o       (icache_req_o[s]),
      .icache_req_ready_i (icache_req_ready_i[s]),
      .icache_rsp_valid_i (icache_rsp_valid_i[s]),
      .icache_rsp_i       (icache_rsp_i[s]),
      .icache_rsp_ready_o (icache_rsp_ready_raw),
      .icache_idle_i      (icache_idle_i[s]),
      .retire_o           (retire_o[s]),
      .part_cfg_i         (part_cfg),
      .core_cfg_i         (core_cfg[s]),
      .rf_inject_i        (rf_inject[s]),
      .mask_inject_i      (mask_inject[s]),
      .part_flush_i       (part_flush),
      .rf_init_done_o     (rf_init_done[s]),
      .rf_inject_busy_o   (rf_inject_busy[s]),
      .part_resident_o    (sc_resident[s]),
      .region_zeroed_o    (region_zeroed[s]),
      .part_busy_o        (sc_part_busy[s]),
      .fault_evt_o        (sc_fault_evt[s]),
      .ecc_corrected_o    (ecc_corrected[s]),
      .starve_wd_o        (starve_wd[s]),
      .progress_wd_o      (progress_wd[s]),
      .issued_o           (issued[s]),
      .reclaimed_o        (reclaimed[s]),
      .free_slots_o       (free_slots[s]),
      .rank_o             (rank[s]),
      .issue_o            (issue[s]),
      .slot_info_o        (slot_info[s]),
      .mem_in_o           (mem_in[s]),
      .trk_avail_i        (trk_avail[s]),
      .store_pending_i    (store_pending[s]),
      .mem_credit_i       (mem_credit[s]),
      .ld_wr_i            (ld_wr[s]),
      .ld_wr_free_o       (ld_wr_free[s]),
      .ld_wr_reclaim_free_o (ld_wr_reclaim_free[s]),
      .ld_lend_i          (ld_lend[s]),
      .mem_sb_clr_i       (mem_sb_clr[s]),
      .mem_retire_i       (mem_retire[s]),
      .slot_rst_no        (slot_rst_n[s]),
      .fetch_rst_no       (fetch_rst_n[s])
    );

    // Hold the sub-core's ports idle while the unit behind each is in reset
    assign sc_launch_ready[s] = launch_ready_raw & {NumParts{slot_rst_n[s]}};
    assign sc_done_valid[s] = done_valid_raw & slot_rst_n[s];
    assign icache_req_valid_o[s] = icache_req_valid_raw & fetch_rst_n[s];
    assign icache_rsp_ready_o[s] = icache_rsp_ready_raw & fetch_rst_n[s];
  end

  // Launch distribution and completion merge
  if (SubCores == 2) begin : g_two
    logic  dist_rst_n;
    logic  merge_rst_n;
    logic  dist_done_valid;
    done_t dist_done;
    logic  dist_done_ready;

    ksc_reset_stage u_dist_reset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_i (rst_sync_n),
      .rst_no    (dist_rst_n)
    );

    ksc_reset_stage u_merge_reset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_i (rst_sync_n),
      .rst_no    (merge_rst_n)
    );

    ksc_launch_dist #(
      .SubCores (SubCores)
    ) u_launch_dist (
      .clk_i              (clk_i),
      .rst_ni             (dist_rst_n),
      .launch_valid_i     (launch_valid_i),
      .launch_i           (launch_i),
      .launch_ready_o     (launch_ready),
      .part_cfg_i         (part_cfg),
      .core_cfg_i         (core_cfg),
      .rf_init_done_i     (rf_init_done),
      .region_zeroed_i    (region_zeroed),
      .sc_resident_i      (sc_resident),
      .free_slots_i       (free_slots),
      .sc_launch_valid_o  (sc_launch_valid),
      .sc_launch_o        (sc_launch),
      .sc_launch_ready_i  (sc_launch_ready),
      .dist_done_valid_o  (dist_done_valid),
      .dist_done_o        (dist_done),
      .dist_done_ready_i  (dist_done_ready),
      .part_resident_o    (dist_resident)
    );

    ksc_done_merge #(
      .SubCores (SubCores)
    ) u_done_merge (
      .clk_i             (clk_i),
      .rst_ni            (merge_rst_n),
      .sc_done_valid_i   (sc_done_valid),
      .sc_done_i         (sc_done),
      .sc_done_ready_o   (sc_done_ready),
      .dist_done_valid_i (dist_done_valid),
      .dist_done_i       (dist_done),
      .dist_done_ready_o (dist_done_ready),
      .done_valid_o      (done_valid),
      .done_o            (done_o),
      .done_ready_i      (done_ready_i)
    );

    // Gate the shared launch and completion ports by the distributor and the merge
    assign launch_ready_o = launch_ready & {NumParts{dist_rst_n}};
    assign done_valid_o = done_valid & merge_rst_n;
  end else begin : g_one
    // Connect the launch and completion ports straight to the single sub-core
    assign sc_launch_valid[0] = launch_valid_i;
    assign sc_launch[0] = launch_i;
    assign launch_ready = sc_launch_ready[0];
    assign done_valid = sc_done_valid[0];
    assign done_o = sc_done[0];
    assign sc_done_ready[0] = done_ready_i;
    assign dist_resident = '0;

    assign launch_ready_o = launch_ready;
    assign done_valid_o = done_valid;

    // Free slot counts serve only the distributor
    logic unused_one;
    assign unused_one = ^free_slots;
  end

  // Memory pipe
  ksc_mem_pipe #(
    .SubCores (SubCores)
  ) u_mem_pipe (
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
    .ld_wr_reclaim_free_i (ld_wr_reclaim_free),
    .ld_lend_o       (ld_lend),
    .sb_clr_o        (mem_sb_clr),
    .retire_o        (mem_retire),
    .part_flush_i    (part_flush),
    .part_busy_o     (mem_part_busy),
    .tags_held_o     (tags_held),
    .unowned_o       (mem_unowned)
  );

  // Hold the memory and APB ports idle while the unit behind each is in reset
  assign mem_req_valid_o = mem_req_valid & rst_unit_n[RstMem];
  assign mem_rsp_ready_o = mem_rsp_ready & rst_unit_n[RstMem];
  assign pready_o = pready & rst_unit_n[RstSafety];

endmodule
