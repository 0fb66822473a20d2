// Memory pipe

`include "ksc_assert.svh"

module ksc_mem_pipe
  import ksc_pkg::*;
#(
    parameter int unsigned Tags     = NumMemTags,
    parameter int unsigned SubCores = 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    output logic                                                    mem_req_valid_o,
    output mem_req_t                                                mem_req_o,
    input  logic                                                    mem_req_ready_i,
    input  logic                                                    mem_rsp_valid_i,
    input  mem_rsp_t                                                mem_rsp_i,
    output logic                                                    mem_rsp_ready_o,
    input  logic                                                    mem_idle_i,
    input  part_cfg_t  [NumParts-1:0]                               part_cfg_i,
    input  rank_t      [SubCores-1:0]                               rank_i,
    input  slot_info_t [SubCores-1:0][NumSlots-1:0]                 slot_info_i,
    input  issue_t     [SubCores-1:0]                               issue_i,
    output logic       [SubCores-1:0][NumSlots-1:0]                 trk_avail_o,
    output logic       [SubCores-1:0][NumSlots-1:0]                 store_pending_o,
    input  mem_in_t    [SubCores-1:0]                               mem_in_i,
    output logic       [SubCores-1:0][NumParts-1:0][MemCreditW-1:0] mem_credit_o,
    output ld_wr_t     [SubCores-1:0]                               ld_wr_o,
    input  logic       [SubCores-1:0][NumBanks-1:0]                 ld_wr_free_i,
    input  logic       [SubCores-1:0][NumBanks-1:0]                 ld_wr_reclaim_free_i,
    output ld_lend_t   [SubCores-1:0][NumBanks-1:0]                 ld_lend_o,
    output sb_clr_t    [SubCores-1:0]                               sb_clr_o,
    output retire_t    [SubCores-1:0]                               retire_o,
    input  logic       [NumParts-1:0]                               part_flush_i,
    output logic       [NumParts-1:0]                               part_busy_o,
    output logic       [NumParts-1:0][ TagCountW-1:0]               tags_held_o,
    output fault_evt_t                                              unowned_o
);

  // Events toward the trackers, each with a valid bit per sub-core
  logic [SubCores-1:0][TrkW-1:0] mem_in_entry;
  logic [SubCores-1:0] done_valid;
  slot_t done_slot;
  logic [TrkW-1:0] done_entry;
  trap_cause_e done_cause;
  logic [SubCores-1:0] line_valid;
  slot_t line_slot;
  logic [TrkW-1:0] line_entry;
  logic line_last;
  logic [SubCores-1:0] rsp_done_valid;
  slot_t rsp_done_slot;
  logic [TrkW-1:0] rsp_done_entry;
  logic rsp_done_err;
  logic [NumParts-1:0] queue_busy;
  logic [NumParts-1:0] coal_busy;
  logic [NumParts-1:0] table_busy;

  // Instruction queues and credits
  logic [NumParts-1:0] ctx_free;
  logic [NumParts-1:0] ctx_free_next;
  logic inst_valid;
  mem_in_t inst;
  logic [TrkW-1:0] inst_entry;
  subcore_t inst_subcore;

  ksc_mem_queue #(
      .SubCores(SubCores)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue_i),
      .mem_in_i      (mem_in_i),
      .mem_in_entry_i(mem_in_entry),
      .rank_i        (rank_i),
      .part_flush_i  (part_flush_i),
      .ctx_free_i    (ctx_free),
      .ctx_free_next_i(ctx_free_next),
      .mem_credit_o  (mem_credit_o),
      .inst_valid_o  (inst_valid),
      .inst_o        (inst),
      .inst_entry_o  (inst_entry),
      .inst_subcore_o(inst_subcore),
      .part_busy_o   (queue_busy)
  );

  // Coalescer
  logic take_valid;
  logic [MemTagW-1:0] take_tag;
  part_t take_part;
  subcore_t take_subcore;
  slot_t take_slot;
  logic [TrkW-1:0] take_entry;
  logic take_load;
  logic [BankW-1:0] take_bank;
  logic [RowW-1:0] take_row;
  logic take_reclaimed;
  mask_t take_lanes;
  logic [WarpSize-1:0][LaneW-1:0] take_offsets;
  logic accept_valid;
  logic [MemTagW-1:0] accept_tag;
  logic accept_orphan;
  logic [Tags-1:0] tag_free;
  logic req_enable;

  ksc_mem_coalescer #(
      .Tags    (Tags),
      .SubCores(SubCores)
  ) u_coalescer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inst_valid_i    (inst_valid),
      .inst_i          (inst),
      .inst_entry_i    (inst_entry),
      .inst_subcore_i  (inst_subcore),
      .rank_i          (rank_i),
      .part_cfg_i      (part_cfg_i),
      .part_flush_i    (part_flush_i),
      .held_i          (tags_held_o),
      .tag_free_i      (tag_free),
      .req_enable_i    (req_enable),
      .mem_req_valid_o (mem_req_valid_o),
      .mem_req_o       (mem_req_o),
      .mem_req_ready_i (mem_req_ready_i),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .done_entry_o    (done_entry),
      .done_cause_o    (done_cause),
      .line_valid_o    (line_valid),
      .line_slot_o     (line_slot),
      .line_entry_o    (line_entry),
      .line_last_o     (line_last),
      .take_valid_o    (take_valid),
      .take_tag_o      (take_tag),
      .take_part_o     (take_part),
      .take_subcore_o  (take_subcore),
      .take_slot_o     (take_slot),
      .take_entry_o    (take_entry),
      .take_load_o     (take_load),
      .take_bank_o     (take_bank),
      .take_row_o      (take_row),
      .take_reclaimed_o(take_reclaimed),
      .take_lanes_o    (take_lanes),
      .take_offsets_o  (take_offsets),
      .accept_valid_o  (accept_valid),
      .accept_tag_o    (accept_tag),
      .accept_orphan_o (accept_orphan),
      .ctx_free_o      (ctx_free),
      .ctx_free_next_o (ctx_free_next),
      .part_busy_o     (coal_busy)
  );

  // Tag table and responses
  logic [SubCores-1:0] buf_wr_valid;
  logic [MemTagW-1:0] buf_wr_tag;
  mask_t buf_wr_mask;
  warp_data_t buf_wr_data;
  logic [SubCores-1:0] release_valid;
  logic [SubCores-1:0][MemTagW-1:0] release_tag;
  logic [SubCores-1:0][Tags-1:0] tag_buffered;
  logic [SubCores-1:0][Tags-1:0] tag_waiting;
  part_t [Tags-1:0] tag_part;
  slot_t [Tags-1:0] tag_slot;
  logic [Tags-1:0][TrkW-1:0] tag_entry;
  logic [Tags-1:0][BankW-1:0] tag_bank;
  logic [Tags-1:0][RowW-1:0] tag_row;
  logic [Tags-1:0] tag_reclaimed;

  ksc_mem_table #(
      .Tags    (Tags),
      .SubCores(SubCores)
  ) u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .take_valid_i    (take_valid),
      .take_tag_i      (take_tag),
      .take_part_i     (take_part),
      .take_subcore_i  (take_subcore),
      .take_slot_i     (take_slot),
      .take_entry_i    (take_entry),
      .take_load_i     (take_load),
      .take_bank_i     (take_bank),
      .take_row_i      (take_row),
      .take_reclaimed_i(take_reclaimed),
      .take_lanes_i    (take_lanes),
      .take_offsets_i  (take_offsets),
      .accept_valid_i  (accept_valid),
      .accept_tag_i    (accept_tag),
      .accept_orphan_i (accept_orphan),
      .mem_rsp_valid_i (mem_rsp_valid_i),
      .mem_rsp_i       (mem_rsp_i),
      .mem_rsp_ready_o (mem_rsp_ready_o),
      .mem_idle_i      (mem_idle_i),
      .req_enable_o    (req_enable),
      .part_cfg_i      (part_cfg_i),
      .part_flush_i    (part_flush_i),
      .buf_wr_valid_o  (buf_wr_valid),
      .buf_wr_tag_o    (buf_wr_tag),
      .buf_wr_mask_o   (buf_wr_mask),
      .buf_wr_data_o   (buf_wr_data),
      .release_valid_i (release_valid),
      .release_tag_i   (release_tag),
      .tag_buffered_o  (tag_buffered),
      .tag_waiting_o   (tag_waiting),
      .tag_part_o      (tag_part),
      .tag_slot_o      (tag_slot),
      .tag_entry_o     (tag_entry),
      .tag_bank_o      (tag_bank),
      .tag_row_o       (tag_row),
      .tag_reclaimed_o (tag_reclaimed),
      .rsp_done_valid_o(rsp_done_valid),
      .rsp_done_slot_o (rsp_done_slot),
      .rsp_done_entry_o(rsp_done_entry),
      .rsp_done_err_o  (rsp_done_err),
      .tag_free_o      (tag_free),
      .held_o          (tags_held_o),
      .part_busy_o     (table_busy),
      .unowned_o       (unowned_o)
  );

  // Per sub-core: load-data buffer and load writes, tracker and retire. The trackers chain their
  // busy flags, so that the first reports the whole pipe.
  logic [SubCores-1:0][NumParts-1:0] trk_busy;

  for (genvar s = 0; s < SubCores; s++) begin : g_sub
    logic [2*NumBanks-1:0] ld_done_valid;
    slot_t [2*NumBanks-1:0] ld_done_slot;
    logic [2*NumBanks-1:0][TrkW-1:0] ld_done_entry;
    logic [2*NumBanks-1:0][DataW-1:0] ld_done_sig;
    logic [NumParts-1:0] ldbuf_busy;
    logic [NumParts-1:0] peer_busy;

    ksc_mem_ldbuf #(
        .Tags(Tags)
    ) u_ldbuf (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rank_i         (rank_i[s]),
        .part_flush_i   (part_flush_i),
        .buf_wr_valid_i (buf_wr_valid[s]),
        .buf_wr_tag_i   (buf_wr_tag),
        .buf_wr_mask_i  (buf_wr_mask),
        .buf_wr_data_i  (buf_wr_data),
        .release_valid_o(release_valid[s]),
        .release_tag_o  (release_tag[s]),
        .tag_buffered_i (tag_buffered[s]),
        .tag_waiting_i  (tag_waiting[s]),
        .tag_part_i     (tag_part),
        .tag_slot_i     (tag_slot),
        .tag_entry_i    (tag_entry),
        .tag_bank_i     (tag_bank),
        .tag_row_i      (tag_row),
        .tag_reclaimed_i(tag_reclaimed),
        .ld_wr_o        (ld_wr_o[s]),
        .ld_wr_free_i   (ld_wr_free_i[s]),
        .ld_wr_reclaim_free_i(ld_wr_reclaim_free_i[s]),
        .ld_lend_o      (ld_lend_o[s]),
        .ld_done_valid_o(ld_done_valid),
        .ld_done_slot_o (ld_done_slot),
        .ld_done_entry_o(ld_done_entry),
        .ld_done_sig_o  (ld_done_sig),
        .part_busy_o    (ldbuf_busy)
    );

    if (s == SubCores - 1) begin : g_last
      assign peer_busy = '0;
    end else begin : g_chain
      assign peer_busy = trk_busy[s+1];
    end

    ksc_mem_tracker u_tracker (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .slot_info_i     (slot_info_i[s]),
        .issue_i         (issue_i[s]),
        .mem_in_i        (mem_in_i[s]),
        .part_flush_i    (part_flush_i),
        .mem_in_entry_o  (mem_in_entry[s]),
        .done_valid_i    (done_valid[s]),
        .done_slot_i     (done_slot),
        .done_entry_i    (done_entry),
        .done_cause_i    (done_cause),
        .line_valid_i    (line_valid[s]),
        .line_slot_i     (line_slot),
        .line_entry_i    (line_entry),
        .line_last_i     (line_last),
        .rsp_done_valid_i(rsp_done_valid[s]),
        .rsp_done_slot_i (rsp_done_slot),
        .rsp_done_entry_i(rsp_done_entry),
        .rsp_done_err_i  (rsp_done_err),
        .ld_done_valid_i (ld_done_valid),
        .ld_done_slot_i  (ld_done_slot),
        .ld_done_entry_i (ld_done_entry),
        .ld_done_sig_i   (ld_done_sig),
        .retire_o        (retire_o[s]),
        .sb_clr_o        (sb_clr_o[s]),
        .trk_avail_o     (trk_avail_o[s]),
        .store_pending_o (store_pending_o[s]),
        .queue_busy_i    ((s == 0) ? queue_busy : '0),
        .coal_busy_i     ((s == 0) ? coal_busy : '0),
        .table_busy_i    ((s == 0) ? table_busy : '0),
        .ldbuf_busy_i    (ldbuf_busy),
        .peer_busy_i     (peer_busy),
        .part_busy_o     (trk_busy[s])
    );
  end

  assign part_busy_o = trk_busy[0];

endmodule
