// Memory outstanding table and response path

`include "ksc_assert.svh"

module ksc_mem_table
  import ksc_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       take_valid_i,
    input  logic       [   MemTagW-1:0]                take_tag_i,
    input  part_t                                      take_part_i,
    input  slot_t                                      take_slot_i,
    input  logic       [      TrkW-1:0]                take_entry_i,
    input  logic                                       take_load_i,
    input  logic       [     BankW-1:0]                take_bank_i,
    input  logic       [      RowW-1:0]                take_row_i,
    input  logic                                       take_reclaimed_i,
    input  mask_t                                      take_lanes_i,
    input  logic       [  WarpSize-1:0][    LaneW-1:0] take_offsets_i,
    input  logic                                       accept_valid_i,
    input  logic       [   MemTagW-1:0]                accept_tag_i,
    input  logic                                       accept_orphan_i,
    input  logic                                       mem_rsp_valid_i,
    input  mem_rsp_t                                   mem_rsp_i,
    output logic                                       mem_rsp_ready_o,
    input  logic                                       rsp_enable_i,
    input  rank_t                                      rank_i,
    input  part_cfg_t  [  NumParts-1:0]                part_cfg_i,
    input  logic       [  NumParts-1:0]                part_flush_i,
    output ld_wr_t                                     ld_wr_o,
    input  logic                                       ld_wr_ready_i,
    output logic                                       wr_done_valid_o,
    output slot_t                                      wr_done_slot_o,
    output logic       [      TrkW-1:0]                wr_done_entry_o,
    output logic       [     DataW-1:0]                wr_done_sig_o,
    output logic                                       rsp_done_valid_o,
    output slot_t                                      rsp_done_slot_o,
    output logic       [      TrkW-1:0]                rsp_done_entry_o,
    output logic                                       rsp_done_err_o,
    output logic       [NumMemTags-1:0]                tag_free_o,
    output logic       [  NumParts-1:0][TagCountW-1:0] held_o,
    output logic       [  NumParts-1:0]                part_busy_o,
    output fault_evt_t                                 unowned_o
);

  localparam int unsigned OffsetsW = WarpSize * (LaneW + 1);
  // The wrapper builds only whole 128-word macros, so the RAM is made that deep and the tags
  // use its lower half.
  localparam int unsigned OffsetsDepth = 2 * NumMemTags;
  localparam int unsigned OffsetsAddrW = $clog2(OffsetsDepth);

  // Load writes that may wait for a bank. Two cover the write in flight and the one presented,
  // and two more ride out a short bank conflict without holding the port.
  localparam int unsigned WqDepth = 4;
  localparam int unsigned WqPtrW = $clog2(WqDepth);
  localparam int unsigned WqCountW = $clog2(WqDepth + 1);

  // Tag states
  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_PRESENTED,
    TAG_OUTSTANDING
  } tag_state_e;

  // Facts kept per tag
  typedef struct packed {
    part_t            part;
    slot_t            slot;
    logic [TrkW-1:0]  entry;
    logic             load;
    logic [BankW-1:0] bank;
    logic [RowW-1:0]  row;
    logic             reclaimed;
  } tag_info_t;

  tag_state_e [NumMemTags-1:0] state_q, state_d;
  logic [NumMemTags-1:0] orphan_q, orphan_d;
  tag_info_t [NumMemTags-1:0] info_q;
  logic [NumParts-1:0][TagCountW-1:0] held_q, held_d;

  function automatic logic [DataW-1:0] rotate_left(input logic [DataW-1:0] value,
                                                   input logic [LaneW-1:0] amount);
    return DataW'({value, value} >> (DataW - int'(amount)));
  endfunction

  // Response register
  logic r_valid_q;
  logic [MemTagW-1:0] r_tag_q;
  logic [LineDataW-1:0] r_data_q;
  logic r_err_q;
  tag_info_t r_info;
  logic r_owned;
  logic r_orphan;
  logic r_live;
  logic r_place;

  // Load writes waiting for their bank, in response order
  logic [WqDepth-1:0] wq_dead_q;
  part_t [WqDepth-1:0] wq_owner_q;
  slot_t [WqDepth-1:0] wq_slot_q;
  logic [WqDepth-1:0][TrkW-1:0] wq_entry_q;
  logic [WqDepth-1:0] wq_reclaimed_q;
  logic [WqDepth-1:0][BankW-1:0] wq_bank_q;
  logic [WqDepth-1:0][RowW-1:0] wq_row_q;
  mask_t [WqDepth-1:0] wq_mask_q;
  warp_data_t [WqDepth-1:0] wq_data_q;
  logic [WqPtrW-1:0] wq_rd_q, wq_wr_q;
  logic [WqCountW-1:0] wq_count_q;
  logic [WqDepth-1:0] wq_valid;
  logic wq_push;
  logic wq_pop;
  logic head_valid;
  logic head_live;

  // Take a response while the write queue keeps a place for it. A load in the response
  // register holds its place from the cycle it was taken, so ready never waits on the write port.
  logic rsp_take;
  logic rsp_room;

  assign r_place = r_valid_q && r_owned && !r_orphan && r_info.load && !r_err_q;

  // A tag freed by the response in the register still reads as outstanding in this cycle, so a
  // second response with the same tag right behind it is caught here and reported as unowned.
  logic r_frees_tag;

  assign r_frees_tag = r_valid_q && r_owned && (r_tag_q == mem_rsp_i.tag);
  assign rsp_room = ({1'b0, wq_count_q} + (WqCountW + 1)'(r_place)) < (WqCountW + 1)'(WqDepth);
  assign mem_rsp_ready_o = !rsp_enable_i || rsp_room;
  assign rsp_take = mem_rsp_valid_i && rsp_enable_i && rsp_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_tag_q   <= '0;
      r_err_q   <= 1'b0;
      r_owned   <= 1'b0;
      r_orphan  <= 1'b0;
    end else begin
      r_valid_q <= rsp_take;
      if (rsp_take) begin
        r_tag_q  <= mem_rsp_i.tag;
        r_err_q  <= mem_rsp_i.err;
        r_owned  <= (state_q[mem_rsp_i.tag] == TAG_OUTSTANDING) && !r_frees_tag;
        r_orphan <= orphan_q[mem_rsp_i.tag];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      r_data_q <= mem_rsp_i.data;
      r_info   <= info_q[mem_rsp_i.tag];
    end
  end

  // Read the lane offsets of the tag
  logic [OffsetsW-1:0] offsets_wr;
  logic [OffsetsW-1:0] offsets_rd;

  always_comb begin
    for (int l = 0; l < WarpSize; l++) begin
      offsets_wr[l*(LaneW+1)+:LaneW+1] = {take_lanes_i[l], take_offsets_i[l]};
    end
  end

  ksc_ram_1r1w #(
      .Width(OffsetsW),
      .Depth(OffsetsDepth)
  ) u_offsets (
      .clk_i    (clk_i),
      .rd_en_i  (rsp_take),
      .rd_addr_i(OffsetsAddrW'(mem_rsp_i.tag)),
      .rd_data_o(offsets_rd),
      .wr_en_i  (take_valid_i && take_load_i),
      .wr_addr_i(OffsetsAddrW'(take_tag_i)),
      .wr_data_i(offsets_wr),
      .wr_mask_i('1)
  );

  // Look the response up as it is taken, because an outstanding tag changes only by its own
  // response. A flush that starts meanwhile is caught by the flush check here.
  assign r_live  = r_valid_q && r_owned && !r_orphan && !part_flush_i[r_info.part];
  assign wq_push = r_live && r_info.load && !r_err_q;

  // Unpack the line to the lanes it serves
  mask_t unpack_mask;
  warp_data_t unpack_data;

  always_comb begin
    for (int l = 0; l < WarpSize; l++) begin
      logic [LaneW:0] lane_offset;
      lane_offset = offsets_rd[l*(LaneW+1)+:LaneW+1];
      unpack_mask[l] = lane_offset[LaneW];
      unpack_data[l] = r_data_q[lane_offset[LaneW-1:0]*DataW+:DataW];
    end
  end

  // Mark the queue entries in use
  always_comb begin
    for (int i = 0; i < WqDepth; i++) begin
      wq_valid[i] = (WqPtrW'(i) - wq_rd_q) < WqPtrW'(wq_count_q);
    end
    if (wq_count_q == WqCountW'(WqDepth)) begin
      wq_valid = '1;
    end
  end

  // Present the oldest load write, and drop a write of a flushed partition at the head
  assign head_valid = (wq_count_q != '0);
  assign head_live = head_valid && !wq_dead_q[wq_rd_q] && !part_flush_i[wq_owner_q[wq_rd_q]];
  assign wq_pop = head_valid && (!head_live || ld_wr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_rd_q <= '0;
      wq_wr_q <= '0;
      wq_count_q <= '0;
      wq_dead_q <= '0;
      wq_owner_q <= '0;
    end else begin
      if (wq_pop) begin
        wq_rd_q <= wq_rd_q + 1'b1;
      end
      if (wq_push) begin
        wq_wr_q <= wq_wr_q + 1'b1;
        wq_owner_q[wq_wr_q] <= r_info.part;
      end
      wq_count_q <= wq_count_q + WqCountW'(wq_push) - WqCountW'(wq_pop);
      for (int i = 0; i < WqDepth; i++) begin
        if (wq_push && (wq_wr_q == WqPtrW'(i))) begin
          wq_dead_q[i] <= 1'b0;
        end else if (part_flush_i[wq_owner_q[i]]) begin
          wq_dead_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_push) begin
      wq_slot_q[wq_wr_q] <= r_info.slot;
      wq_entry_q[wq_wr_q] <= r_info.entry;
      wq_reclaimed_q[wq_wr_q] <= r_info.reclaimed;
      wq_bank_q[wq_wr_q] <= r_info.bank;
      wq_row_q[wq_wr_q] <= r_info.row;
      wq_mask_q[wq_wr_q] <= unpack_mask;
      wq_data_q[wq_wr_q] <= unpack_data;
    end
  end

  // Note which partitions hold tags whose responses may wait behind the port
  logic [NumParts-1:0] wait_budget_q, wait_budget_d;
  logic [NumParts-1:0] wait_reclaimed_q, wait_reclaimed_d;

  always_comb begin
    wait_budget_d = '0;
    wait_reclaimed_d = '0;
    for (int t = 0; t < NumMemTags; t++) begin
      if (state_q[t] == TAG_OUTSTANDING) begin
        if (info_q[t].reclaimed) begin
          wait_reclaimed_d[info_q[t].part] = 1'b1;
        end else begin
          wait_budget_d[info_q[t].part] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_budget_q <= '0;
      wait_reclaimed_q <= '0;
    end else begin
      wait_budget_q <= wait_budget_d;
      wait_reclaimed_q <= wait_reclaimed_d;
    end
  end

  // Lend the head write the highest rank among the queued writes, the load in the response
  // register and the partitions with outstanding tags. The lent rank is registered, so the
  // writeback sees it one cycle late, and the load in the response register is counted so
  // that a write entering an empty queue already carries its own rank.
  part_t lend_part, lend_part_q;
  logic lend_reclaimed, lend_reclaimed_q;

  always_comb begin
    logic [NumParts-1:0] want_budget;
    logic [NumParts-1:0] want_reclaimed;
    logic [PartW:0] best;
    logic found;
    want_budget = wait_budget_q;
    want_reclaimed = wait_reclaimed_q;
    for (int i = 0; i < WqDepth; i++) begin
      if (wq_valid[i]) begin
        want_budget[wq_owner_q[i]] |= !wq_reclaimed_q[i];
        want_reclaimed[wq_owner_q[i]] |= wq_reclaimed_q[i];
      end
    end
    if (r_valid_q && r_owned && r_info.load) begin
      want_budget[r_info.part] |= !r_info.reclaimed;
      want_reclaimed[r_info.part] |= r_info.reclaimed;
    end
    lend_part = '0;
    lend_reclaimed = 1'b0;
    best = '0;
    found = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      if (want_reclaimed[p] && (!found || (rank_key(rank_i, PartW'(p), 1'b1) > best))) begin
        best = rank_key(rank_i, PartW'(p), 1'b1);
        lend_part = PartW'(p);
        lend_reclaimed = 1'b1;
        found = 1'b1;
      end
      if (want_budget[p] && (!found || (rank_key(rank_i, PartW'(p), 1'b0) > best))) begin
        best = rank_key(rank_i, PartW'(p), 1'b0);
        lend_part = PartW'(p);
        lend_reclaimed = 1'b0;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lend_part_q <= '0;
      lend_reclaimed_q <= 1'b0;
    end else begin
      lend_part_q <= lend_part;
      lend_reclaimed_q <= lend_reclaimed;
    end
  end

  always_comb begin
    ld_wr_o = '0;
    ld_wr_o.valid = head_live;
    ld_wr_o.bank = wq_bank_q[wq_rd_q];
    ld_wr_o.row = wq_row_q[wq_rd_q];
    ld_wr_o.mask = wq_mask_q[wq_rd_q];
    ld_wr_o.data = wq_data_q[wq_rd_q];
    ld_wr_o.part = lend_part_q;
    ld_wr_o.reclaimed = lend_reclaimed_q;
  end

  // Sign the lanes of a written line
  logic [DataW-1:0] head_sig;

  always_comb begin
    head_sig = '0;
    for (int l = 0; l < WarpSize; l++) begin
      if (wq_mask_q[wq_rd_q][l]) begin
        head_sig ^= rotate_left(wq_data_q[wq_rd_q][l], LaneW'(l));
      end
    end
  end

  // Count a load line done when its data is written
  assign wr_done_valid_o = head_live && ld_wr_ready_i;
  assign wr_done_slot_o = wq_slot_q[wq_rd_q];
  assign wr_done_entry_o = wq_entry_q[wq_rd_q];
  assign wr_done_sig_o = head_sig;

  // Count store and error lines done at once, beside the load writes
  assign rsp_done_valid_o = r_live && (!r_info.load || r_err_q);
  assign rsp_done_slot_o = r_info.slot;
  assign rsp_done_entry_o = r_info.entry;
  assign rsp_done_err_o = r_err_q;

  // Move tags through taken, accepted and freed
  always_comb begin
    state_d  = state_q;
    orphan_d = orphan_q;
    held_d   = held_q;
    if (take_valid_i) begin
      state_d[take_tag_i]  = TAG_PRESENTED;
      orphan_d[take_tag_i] = 1'b0;
      held_d[take_part_i]  = held_d[take_part_i] + 1'b1;
    end
    if (accept_valid_i) begin
      state_d[accept_tag_i]  = TAG_OUTSTANDING;
      orphan_d[accept_tag_i] = accept_orphan_i;
    end
    if (r_valid_q && r_owned) begin
      state_d[r_tag_q] = TAG_FREE;
      held_d[r_info.part] = held_d[r_info.part] - 1'b1;
    end
    for (int t = 0; t < NumMemTags; t++) begin
      if (part_flush_i[info_q[t].part] && (state_q[t] == TAG_OUTSTANDING)) begin
        orphan_d[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: TAG_FREE};
      orphan_q <= '0;
      held_q   <= '0;
    end else begin
      state_q  <= state_d;
      orphan_q <= orphan_d;
      held_q   <= held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_valid_i) begin
      info_q[take_tag_i] <= '{
          part: take_part_i,
          slot: take_slot_i,
          entry: take_entry_i,
          load: take_load_i,
          bank: take_bank_i,
          row: take_row_i,
          reclaimed: take_reclaimed_i
      };
    end
  end

  always_comb begin
    for (int t = 0; t < NumMemTags; t++) begin
      tag_free_o[t] = (state_q[t] == TAG_FREE);
    end
  end

  assign held_o = held_q;

  // Flag a response whose tag is not outstanding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unowned_o <= '0;
    end else begin
      unowned_o <= '0;
      unowned_o.valid <= r_valid_q && !r_owned;
      unowned_o.unowned <= 1'b1;
      unowned_o.fault <= FAULT_NONE;
    end
  end

  always_comb begin
    part_busy_o = '0;
    for (int p = 0; p < NumParts; p++) begin
      part_busy_o[p] = (held_q[p] != '0);
      for (int i = 0; i < WqDepth; i++) begin
        part_busy_o[p] |= wq_valid[i] && (wq_owner_q[i] == PartW'(p));
      end
    end
  end

  // Count tags held per partition from the state
  function automatic logic [TagCountW-1:0] tags_of(input tag_state_e [NumMemTags-1:0] state,
                                                   input tag_info_t [NumMemTags-1:0] info,
                                                   input part_t part);
    logic [TagCountW-1:0] count;
    count = '0;
    for (int t = 0; t < NumMemTags; t++) begin
      if ((state[t] != TAG_FREE) && (info[t].part == part)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Check tag ownership
  `KSC_ASSERT_IF(TakeOnlyFree, take_valid_i, state_q[take_tag_i] == TAG_FREE)
  `KSC_ASSERT_IF(AcceptOnlyPresented, accept_valid_i, state_q[accept_tag_i] == TAG_PRESENTED)
  `KSC_ASSERT_IF(TakeAcceptDiffer, take_valid_i && accept_valid_i, take_tag_i != accept_tag_i)
  `KSC_ASSERT_IF(FreeNotRetaken, r_valid_q && r_owned && take_valid_i, take_tag_i != r_tag_q)
  `KSC_ASSERT(LoadWriteStable, head_live && !ld_wr_ready_i |=> head_valid && $stable
                               ({wq_rd_q, ld_wr_o.bank, ld_wr_o.row, ld_wr_o.mask, ld_wr_o.data}))
  `KSC_ASSERT_IF(PushHasRoom, wq_push, wq_count_q < WqCountW'(WqDepth))
  `KSC_ASSERT_IF(RspHeldOnlyWhenFull, rsp_enable_i && !mem_rsp_ready_o,
                 ({1'b0, wq_count_q} + (WqCountW + 1)'(r_place)) == (WqCountW + 1)'(WqDepth))
  for (genvar p = 0; p < NumParts; p++) begin : g_check
    `KSC_ASSERT(QuotaKept, held_q[p] <= part_cfg_i[p].tag_quota)
    `KSC_ASSERT(HeldMatchesTags, held_q[p] == tags_of(state_q, info_q, PartW'(p)))
  end

endmodule
