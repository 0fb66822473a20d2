// Register file

module ksc_regfile
  import ksc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  rf_rd_req_t [ NumBanks-1:0] rd_req_i,
    output rf_rd_rsp_t [ NumBanks-1:0] rd_rsp_o,
    input  rf_wr_t     [ NumBanks-1:0] wr_i,
    output logic       [ NumBanks-1:0] rd_blocked_o,
    output logic       [ NumBanks-1:0] wr_blocked_o,
    input  logic                       pred_rd_valid_i,
    input  slot_t                      pred_rd_slot_i,
    output mask_t      [ NumPreds-1:0] pred_rd_data_o,
    output logic                       pred_rd_err_o,
    input  pred_wr_t   [NumPredWr-1:0] pred_wr_i,
    input  warp_init_t                 warp_init_i,
    input  part_cfg_t  [ NumParts-1:0] part_cfg_i,
    input  core_cfg_t                  core_cfg_i,
    input  rf_inject_t                 inject_i,
    output logic                       inject_busy_o,
    output logic                       init_done_o,
    output fault_evt_t                 rd_fault_o,
    output fault_evt_t                 scrub_fault_o,
    output fault_evt_t                 verify_fault_o,
    output fault_evt_t                 pred_fault_o,
    output logic       [ NumParts-1:0] ecc_corrected_o
);

  `include "ksc_assert.svh"

  // Port fields for the control block
  logic [NumBanks-1:0] wr_valid;
  logic [NumBanks-1:0][RowW-1:0] wr_row;
  mask_t [NumBanks-1:0] wr_mask;
  logic [NumBanks-1:0] rd_rsp_valid;
  logic [NumBanks-1:0] rd_rsp_err_single;
  logic [NumBanks-1:0] rd_rsp_err_double;

  // Bank ports
  logic [NumBanks-1:0] bank_rd_allow;
  logic [NumBanks-1:0] bank_maint_rd;
  logic [RowW-1:0] bank_maint_row;
  logic [NumBanks-1:0] bank_wr_allow;
  logic bank_clear;
  logic [RowW-1:0] bank_clear_row;
  logic [NumBanks-1:0] bank_raw;
  logic [RowW-1:0] bank_raw_row;
  logic [LaneW-1:0] bank_raw_word;
  logic [EccW-1:0] bank_raw_flip;
  logic [NumBanks-1:0] bank_held;
  logic [RowW-1:0] bank_held_row;
  mask_t bank_held_mask;
  warp_data_t bank_held_data;
  logic [NumBanks-1:0] rsp_valid;
  logic [NumBanks-1:0] rsp_maint;
  logic [NumBanks-1:0][RowW-1:0] rsp_row;
  part_t [NumBanks-1:0] rsp_part;
  logic [NumBanks-1:0] rsp_owned;
  part_t [NumBanks-1:0] rsp_owner;
  logic [NumBanks-1:0] rsp_dirty;
  logic [NumBanks-1:0] rsp_replaced;
  warp_data_t [NumBanks-1:0] rsp_data;
  mask_t [NumBanks-1:0] rsp_single;
  mask_t [NumBanks-1:0] rsp_double;
  logic [NumParts-1:0][BlockCountW-1:0] region_base;
  logic [NumParts-1:0][BlockCountW-1:0] region_limit;

  // Gather the write fields that the control block follows
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      wr_valid[b] = wr_i[b].valid;
      wr_row[b]   = wr_i[b].row;
      wr_mask[b]  = wr_i[b].mask;
    end
  end

  // Scrubber, injection, port sharing, fault reports and predicate file
  ksc_rf_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .wr_valid_i         (wr_valid),
      .wr_row_i           (wr_row),
      .wr_mask_i          (wr_mask),
      .rd_rsp_valid_o     (rd_rsp_valid),
      .rd_rsp_err_single_o(rd_rsp_err_single),
      .rd_rsp_err_double_o(rd_rsp_err_double),
      .rd_blocked_o       (rd_blocked_o),
      .wr_blocked_o       (wr_blocked_o),
      .pred_rd_valid_i    (pred_rd_valid_i),
      .pred_rd_slot_i     (pred_rd_slot_i),
      .pred_rd_data_o     (pred_rd_data_o),
      .pred_rd_err_o      (pred_rd_err_o),
      .pred_wr_i          (pred_wr_i),
      .warp_init_i        (warp_init_i),
      .core_cfg_i         (core_cfg_i),
      .inject_i           (inject_i),
      .inject_busy_o      (inject_busy_o),
      .init_done_o        (init_done_o),
      .rd_fault_o         (rd_fault_o),
      .scrub_fault_o      (scrub_fault_o),
      .verify_fault_o     (verify_fault_o),
      .pred_fault_o       (pred_fault_o),
      .ecc_corrected_o    (ecc_corrected_o),
      .bank_rd_allow_o    (bank_rd_allow),
      .bank_maint_rd_o    (bank_maint_rd),
      .bank_maint_row_o   (bank_maint_row),
      .bank_wr_allow_o    (bank_wr_allow),
      .bank_clear_o       (bank_clear),
      .bank_clear_row_o   (bank_clear_row),
      .bank_raw_o         (bank_raw),
      .bank_raw_row_o     (bank_raw_row),
      .bank_raw_word_o    (bank_raw_word),
      .bank_raw_flip_o    (bank_raw_flip),
      .bank_held_o        (bank_held),
      .bank_held_row_o    (bank_held_row),
      .bank_held_mask_o   (bank_held_mask),
      .bank_held_data_o   (bank_held_data),
      .rsp_valid_i        (rsp_valid),
      .rsp_maint_i        (rsp_maint),
      .rsp_row_i          (rsp_row),
      .rsp_part_i         (rsp_part),
      .rsp_owned_i        (rsp_owned),
      .rsp_owner_i        (rsp_owner),
      .rsp_dirty_i        (rsp_dirty),
      .rsp_replaced_i     (rsp_replaced),
      .rsp_data_i         (rsp_data),
      .rsp_single_i       (rsp_single),
      .rsp_double_i       (rsp_double)
  );

  // Gather the partition regions
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      region_base[p]  = part_cfg_i[p].reg_base;
      region_limit[p] = part_cfg_i[p].reg_limit;
    end
  end

  // Banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    ksc_rf_bank u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .region_base_i (region_base),
        .region_limit_i(region_limit),
        .rd_req_i      (rd_req_i[b]),
        .rd_allow_i    (bank_rd_allow[b]),
        .maint_rd_i    (bank_maint_rd[b]),
        .maint_row_i   (bank_maint_row),
        .wr_i          (wr_i[b]),
        .wr_allow_i    (bank_wr_allow[b]),
        .clear_i       (bank_clear),
        .clear_row_i   (bank_clear_row),
        .raw_i         (bank_raw[b]),
        .raw_row_i     (bank_raw_row),
        .raw_word_i    (bank_raw_word),
        .raw_flip_i    (bank_raw_flip),
        .held_i        (bank_held[b]),
        .held_row_i    (bank_held_row),
        .held_mask_i   (bank_held_mask),
        .held_data_i   (bank_held_data),
        .rsp_valid_o   (rsp_valid[b]),
        .rsp_maint_o   (rsp_maint[b]),
        .rsp_row_o     (rsp_row[b]),
        .rsp_part_o    (rsp_part[b]),
        .rsp_owned_o   (rsp_owned[b]),
        .rsp_owner_o   (rsp_owner[b]),
        .rsp_dirty_o   (rsp_dirty[b]),
        .rsp_replaced_o(rsp_replaced[b]),
        .rsp_data_o    (rsp_data[b]),
        .rsp_single_o  (rsp_single[b]),
        .rsp_double_o  (rsp_double[b])
    );
  end

  // Join each collector response from the bank's data and the control block's flags
  for (genvar b = 0; b < NumBanks; b++) begin : g_rsp
    assign rd_rsp_o[b].valid = rd_rsp_valid[b];
    assign rd_rsp_o[b].data = rsp_data[b];
    assign rd_rsp_o[b].err_single = rd_rsp_err_single[b];
    assign rd_rsp_o[b].err_double = rd_rsp_err_double[b];
  end

  // Port rules of the collector and the writeback arbiter
  for (genvar b = 0; b < NumBanks; b++) begin : g_assert
    `KSC_ASSERT(ReadBlockedAhead, rd_req_i[b].valid |-> !$past(rd_blocked_o[b]))
    `KSC_ASSERT(WriteNotBlocked, wr_i[b].valid |-> !$past(wr_blocked_o[b]))
  end

endmodule
