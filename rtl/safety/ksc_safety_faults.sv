// Safety manager fault intake

module ksc_safety_faults
  import ksc_pkg::*;
#(
    parameter int unsigned SubCores = 1,
    parameter int unsigned FaultW = 10,
    parameter int unsigned NumFatal = 5,
    parameter int unsigned FlagStarve = 8,
    parameter int unsigned FlagProgress = 9,
    localparam int unsigned EccStepW = $clog2(SubCores + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  part_state_e  [NumParts-1:0]                  state_i,
    input  logic         [NumParts-1:0]                  enable_i,
    input  logic         [SubCores-1:0][   NumParts-1:0] region_zeroed_i,
    input  fault_evt_t   [SubCores-1:0][NumFaultSrc-1:0] fault_evt_i,
    input  logic         [SubCores-1:0][   NumParts-1:0] ecc_corrected_i,
    input  logic         [SubCores-1:0][   NumParts-1:0] starve_wd_i,
    input  logic         [SubCores-1:0][   NumParts-1:0] progress_wd_i,
    output logic         [NumParts-1:0][     FaultW-1:0] fault_set_o,
    output logic         [NumParts-1:0]                  fatal_o,
    output fault_class_e [NumParts-1:0]                  first_class_o,
    output subcore_t     [NumParts-1:0]                  first_subcore_o,
    output logic         [         1:0]                  unowned_set_o,
    output logic         [NumParts-1:0][   EccStepW-1:0] ecc_step_o
);

  `include "ksc_assert.svh"

  localparam int unsigned UnownedMem = 0;
  localparam int unsigned UnownedEcc = 1;

  // Clear-pending flag per sub-core and partition
  logic [SubCores-1:0][NumParts-1:0] clear_pend_q, clear_pend_d;
  logic [SubCores-1:0][NumParts-1:0] region_idle;

  // Hold the flag from the enable until that sub-core has cleared the region, or until a kill or
  // halt during the clear has ended
  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        clear_pend_d[s][p] = enable_i[p] ||
                             (clear_pend_q[s][p] && !region_zeroed_i[s][p] &&
                              (state_i[p] != PART_DISABLED) && (state_i[p] != PART_HALTED));
        region_idle[s][p] = (state_i[p] == PART_DISABLED) || clear_pend_q[s][p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pend_q <= '0;
    end else begin
      clear_pend_q <= clear_pend_d;
    end
  end

  // Treat a scrub or verify report of a partition that does not run yet, or whose region this
  // sub-core still clears, as a report of an unowned row
  logic [NumFaultSrc-1:0] maint_src;
  logic [SubCores-1:0][NumFaultSrc-1:0] evt_unowned;

  always_comb begin
    for (int i = 0; i < NumFaultSrc; i++) begin
      maint_src[i] = (i == FaultSrcRfScrub) || (i == FaultSrcRfVerify);
    end
    for (int s = 0; s < SubCores; s++) begin
      for (int i = 0; i < NumFaultSrc; i++) begin
        evt_unowned[s][i] = fault_evt_i[s][i].unowned ||
                            (maint_src[i] && region_idle[s][fault_evt_i[s][i].part]);
      end
    end
  end

  // Sort events into flags. The last write wins, so walking from the highest index of the last
  // sub-core down leaves the class of sub-core 0's lowest source.
  logic [SubCores-1:0][NumParts-1:0] fatal_src;

  always_comb begin
    fault_set_o     = '0;
    fatal_o         = '0;
    first_class_o   = '{default: FAULT_NONE};
    first_subcore_o = '0;
    unowned_set_o   = '0;
    fatal_src       = '0;
    for (int s = SubCores - 1; s >= 0; s--) begin
      for (int i = NumFaultSrc - 1; i >= 0; i--) begin
        if (fault_evt_i[s][i].valid) begin
          if (evt_unowned[s][i]) begin
            if (i == FaultSrcMem) begin
              unowned_set_o[UnownedMem] = 1'b1;
            end else begin
              unowned_set_o[UnownedEcc] = 1'b1;
            end
          end else if (fault_evt_i[s][i].fault != FAULT_NONE) begin
            fault_set_o[fault_evt_i[s][i].part][int'(fault_evt_i[s][i].fault)-1] = 1'b1;
            fatal_o[fault_evt_i[s][i].part] = 1'b1;
            fatal_src[s][fault_evt_i[s][i].part] = 1'b1;
            first_class_o[fault_evt_i[s][i].part] = fault_evt_i[s][i].fault;
            first_subcore_o[fault_evt_i[s][i].part] = subcore_t'(s);
          end
        end
      end
    end

    // Take watchdogs from either sub-core
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        fault_set_o[p][FlagStarve]   = fault_set_o[p][FlagStarve] | starve_wd_i[s][p];
        fault_set_o[p][FlagProgress] = fault_set_o[p][FlagProgress] | progress_wd_i[s][p];
      end
    end
  end

  // Count corrections of both sub-cores
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ecc_step_o[p] = '0;
      for (int s = 0; s < SubCores; s++) begin
        ecc_step_o[p] = ecc_step_o[p] + EccStepW'(ecc_corrected_i[s][p]);
      end
    end
  end

  // Maintenance events of each partition, in sub-cores where it is idle and where it is not
  logic [NumParts-1:0] idle_hit;
  logic [NumParts-1:0] owned_hit;
  logic [SubCores-1:0] other_valid;
  logic scrub_turned;
  logic verify_turned;

  always_comb begin
    idle_hit = '0;
    owned_hit = '0;
    other_valid = '0;
    scrub_turned = 1'b0;
    verify_turned = 1'b0;
    for (int s = 0; s < SubCores; s++) begin
      for (int i = 0; i < NumFaultSrc; i++) begin
        if (fault_evt_i[s][i].valid) begin
          if (!maint_src[i]) begin
            other_valid[s] = 1'b1;
          end else if (region_idle[s][fault_evt_i[s][i].part]) begin
            idle_hit[fault_evt_i[s][i].part] = 1'b1;
          end else begin
            owned_hit[fault_evt_i[s][i].part] = 1'b1;
          end
        end
      end
      scrub_turned = scrub_turned || (fault_evt_i[s][FaultSrcRfScrub].valid &&
                                       !fault_evt_i[s][FaultSrcRfScrub].unowned &&
                                       evt_unowned[s][FaultSrcRfScrub]);
      verify_turned = verify_turned || (fault_evt_i[s][FaultSrcRfVerify].valid &&
                                         !fault_evt_i[s][FaultSrcRfVerify].unowned &&
                                         evt_unowned[s][FaultSrcRfVerify]);
    end
  end

  `KSC_COVER(ScrubReportUnowned, scrub_turned)
  `KSC_COVER(VerifyReportUnowned, verify_turned)

  for (genvar p = 0; p < NumParts; p++) begin : g_part_check
    `KSC_ASSERT_IF(IdleRegionNotFatal, idle_hit[p] && !owned_hit[p] && (other_valid == '0),
                   !fatal_o[p] && (fault_set_o[p][NumFatal-1:0] == '0) && unowned_set_o[UnownedEcc])
    `KSC_ASSERT(FatalFlagsOnlyWithEvent, fatal_o[p] == (fault_set_o[p][NumFatal-1:0] != '0))
    `KSC_ASSERT_IF(
        SubcoreOfFirstEvent, fatal_o[p],
        fatal_src[first_subcore_o[p]][p] && ((first_subcore_o[p] == '0) || !fatal_src[0][p]))
  end

  for (genvar s = 0; s < SubCores; s++) begin : g_subcore_check
    for (genvar p = 0; p < NumParts; p++) begin : g_part
      `KSC_ASSERT(ClearPendingUntilZeroed,
                  (state_i[p] inside {PART_RUNNING, PART_DRAINING}) && !region_zeroed_i[s][p]
                  |-> clear_pend_q[s][p])
    end

    // Only sub-core 0 carries the memory pipe's events
    if (s > 0) begin : g_mem_tied
      `KSC_ASSERT(MemSourceTiedOff, !fault_evt_i[s][FaultSrcMem].valid)
    end
  end

  if (SubCores > 1) begin : g_both_cover
    logic both_fatal;
    assign both_fatal = |(fatal_src[0] & fatal_src[1]);
    `KSC_COVER(BothSubcoresFatal, both_fatal)
  end

endmodule
