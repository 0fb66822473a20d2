// Memory tag proof

module ksc_mem_tags_formal
  import ksc_pkg::*;
#(
    parameter int unsigned Tags     = NumMemTags,
    parameter int unsigned SubCores = 1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    mem_req_ready_i,
    input logic                                    mem_rsp_valid_i,
    input mem_rsp_t                                mem_rsp_i,
    input logic                                    mem_idle_i,
    input part_cfg_t  [NumParts-1:0]               part_cfg_i,
    input rank_t      [SubCores-1:0]               rank_i,
    input slot_info_t [SubCores-1:0][NumSlots-1:0] slot_info_i,
    input issue_t     [SubCores-1:0]               issue_i,
    input mem_in_t    [SubCores-1:0]               mem_in_i,
    input logic       [SubCores-1:0][NumBanks-1:0] ld_wr_free_i,
    input logic       [SubCores-1:0][NumBanks-1:0] ld_wr_reclaim_free_i,
    input logic       [NumParts-1:0]               part_flush_i
);

  logic mem_req_valid;
  mem_req_t mem_req;
  logic mem_rsp_ready;
  logic [SubCores-1:0][NumSlots-1:0] trk_avail, store_pending;
  logic [SubCores-1:0][NumParts-1:0][MemCreditW-1:0] mem_credit;
  ld_wr_t [SubCores-1:0] ld_wr;
  ld_lend_t [SubCores-1:0][NumBanks-1:0] ld_lend;
  sb_clr_t [SubCores-1:0] sb_clr;
  retire_t [SubCores-1:0] retire;
  logic [NumParts-1:0] part_busy;
  logic [NumParts-1:0][TagCountW-1:0] tags_held;
  fault_evt_t unowned;

  ksc_mem_pipe #(
      .Tags    (Tags),
      .SubCores(SubCores)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready),
      .mem_idle_i     (mem_idle_i),
      .part_cfg_i     (part_cfg_i),
      .rank_i         (rank_i),
      .slot_info_i    (slot_info_i),
      .issue_i        (issue_i),
      .trk_avail_o    (trk_avail),
      .store_pending_o(store_pending),
      .mem_in_i       (mem_in_i),
      .mem_credit_o   (mem_credit),
      .ld_wr_o        (ld_wr),
      .ld_wr_free_i   (ld_wr_free_i),
      .ld_wr_reclaim_free_i(ld_wr_reclaim_free_i),
      .ld_lend_o      (ld_lend),
      .sb_clr_o       (sb_clr),
      .retire_o       (retire),
      .part_flush_i   (part_flush_i),
      .part_busy_o    (part_busy),
      .tags_held_o    (tags_held),
      .unowned_o      (unowned)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  logic [NumParts-1:0][TagCountW-1:0] quota_q;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      quota_q[p] <= part_cfg_i[p].tag_quota;
    end
  end

  // Keep quotas fixed, hand over only issued instructions and return only places in use, ordinary
  // and reclaim, in every sub-core
  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (!init_q) begin
      for (int p = 0; p < NumParts; p++) begin
        assume (part_cfg_i[p].tag_quota == quota_q[p]);
      end
    end
    for (int s = 0; s < SubCores; s++) begin
      if (issue_i[s].valid && (issue_i[s].inst.pipe == PIPE_MEM)) begin
        assume (mem_credit[s][issue_i[s].part] != '0);
      end
      if (mem_in_i[s].valid) assume (u_mem.u_queue.handing_q[s][mem_in_i[s].meta.part] != '0);
    end
  end

  // The senders' records are inside the generate blocks of the pipe, which cannot be indexed by a
  // loop variable
  if (SubCores > 1) begin : g_free_two
    always_comb begin
      for (int k = 0; k < NumBanks; k++) begin
        if (ld_wr_free_i[0][k]) begin
          assume (u_mem.g_sub[0].u_ldbuf.rec_used_q[k][u_mem.g_sub[0].u_ldbuf.rec_head_q[k]]);
        end
        if (ld_wr_free_i[1][k]) begin
          assume (u_mem.g_sub[1].u_ldbuf.rec_used_q[k][u_mem.g_sub[1].u_ldbuf.rec_head_q[k]]);
        end
        if (ld_wr_reclaim_free_i[0][k]) begin
          assume (u_mem.g_sub[0].u_ldbuf.reclaim_rec_used_q[k]);
        end
        if (ld_wr_reclaim_free_i[1][k]) begin
          assume (u_mem.g_sub[1].u_ldbuf.reclaim_rec_used_q[k]);
        end
      end
    end
  end else begin : g_free_one
    always_comb begin
      for (int k = 0; k < NumBanks; k++) begin
        if (ld_wr_free_i[0][k]) begin
          assume (u_mem.g_sub[0].u_ldbuf.rec_used_q[k][u_mem.g_sub[0].u_ldbuf.rec_head_q[k]]);
        end
        if (ld_wr_reclaim_free_i[0][k]) begin
          assume (u_mem.g_sub[0].u_ldbuf.reclaim_rec_used_q[k]);
        end
      end
    end
  end

endmodule
