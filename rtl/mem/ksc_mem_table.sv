// Memory tag table and response stage

`include "ksc_assert.svh"

module ksc_mem_table
  import ksc_pkg::*;
#(
    parameter int unsigned Tags     = NumMemTags,
    parameter int unsigned SubCores = 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     take_valid_i,
    input  logic       [ MemTagW-1:0]                take_tag_i,
    input  part_t                                    take_part_i,
    // Unused with one sub-core
    /* verilator lint_off UNUSEDSIGNAL */
    input  subcore_t                                 take_subcore_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_t                                    take_slot_i,
    input  logic       [    TrkW-1:0]                take_entry_i,
    input  logic                                     take_load_i,
    input  logic       [   BankW-1:0]                take_bank_i,
    input  logic       [    RowW-1:0]                take_row_i,
    input  logic                                     take_reclaimed_i,
    input  mask_t                                    take_lanes_i,
    input  logic       [WarpSize-1:0][    LaneW-1:0] take_offsets_i,
    input  logic                                     accept_valid_i,
    input  logic       [ MemTagW-1:0]                accept_tag_i,
    input  logic                                     accept_orphan_i,
    input  logic                                     mem_rsp_valid_i,
    input  mem_rsp_t                                 mem_rsp_i,
    output logic                                     mem_rsp_ready_o,
    input  logic                                     mem_idle_i,
    output logic                                     req_enable_o,
    input  part_cfg_t  [NumParts-1:0]                part_cfg_i,
    input  logic       [NumParts-1:0]                part_flush_i,
    output logic       [SubCores-1:0]                buf_wr_valid_o,
    output logic       [ MemTagW-1:0]                buf_wr_tag_o,
    output mask_t                                    buf_wr_mask_o,
    output warp_data_t                               buf_wr_data_o,
    input  logic       [SubCores-1:0]                release_valid_i,
    input  logic       [SubCores-1:0][  MemTagW-1:0] release_tag_i,
    output logic       [SubCores-1:0][     Tags-1:0] tag_buffered_o,
    output logic       [SubCores-1:0][     Tags-1:0] tag_waiting_o,
    output part_t      [    Tags-1:0]                tag_part_o,
    output slot_t      [    Tags-1:0]                tag_slot_o,
    output logic       [    Tags-1:0][     TrkW-1:0] tag_entry_o,
    output logic       [    Tags-1:0][    BankW-1:0] tag_bank_o,
    output logic       [    Tags-1:0][     RowW-1:0] tag_row_o,
    output logic       [    Tags-1:0]                tag_reclaimed_o,
    output logic       [SubCores-1:0]                rsp_done_valid_o,
    output slot_t                                    rsp_done_slot_o,
    output logic       [    TrkW-1:0]                rsp_done_entry_o,
    output logic                                     rsp_done_err_o,
    output logic       [    Tags-1:0]                tag_free_o,
    output logic       [NumParts-1:0][TagCountW-1:0] held_o,
    output logic       [NumParts-1:0]                part_busy_o,
    output fault_evt_t                               unowned_o
);

  localparam int unsigned OffsetsW = WarpSize * (LaneW + 1);
  // The wrapper builds only whole 128-word macros, so the RAM is made that deep and the tags
  // use its lower half.
  localparam int unsigned OffsetsDepth = 2 * Tags;
  localparam int unsigned OffsetsAddrW = $clog2(OffsetsDepth);

  // Tag states
  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_PRESENTED,
    TAG_OUTSTANDING,
    TAG_BUFFERED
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

  tag_state_e [Tags-1:0] state_q, state_d;
  logic [Tags-1:0] orphan_q, orphan_d;
  tag_info_t [Tags-1:0] info_q;
  subcore_t [Tags-1:0] tag_sub, tag_sub_d;
  logic [NumParts-1:0][TagCountW-1:0] held_q, held_d;

  // Wait for the memory side to drain after reset
  logic idle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q <= 1'b0;
    end else if (mem_idle_i) begin
      idle_seen_q <= 1'b1;
    end
  end

  assign req_enable_o = idle_seen_q;

  // Take every response, and drop those that arrive before the memory side was idle
  logic rsp_take;

  assign mem_rsp_ready_o = 1'b1;
  assign rsp_take = mem_rsp_valid_i && idle_seen_q;

  // Treat a tag number above the table as not outstanding
  logic rsp_known;

  if (Tags < (1 << MemTagW)) begin : g_tag_range
    assign rsp_known = (mem_rsp_i.tag < MemTagW'(Tags));
  end else begin : g_tag_all
    assign rsp_known = 1'b1;
  end

  // Response register
  logic r_valid_q;
  logic [MemTagW-1:0] r_tag_q;
  logic [LineDataW-1:0] r_data_q;
  logic r_err_q;
  // The bank, row and rank of a tag reach the sender from the table itself
  /* verilator lint_off UNUSEDSIGNAL */
  tag_info_t r_info;
  /* verilator lint_on UNUSEDSIGNAL */
  subcore_t r_sub;
  logic r_owned;
  logic r_orphan;
  logic r_live;

  // A tag freed or buffered by the response in the register still reads as outstanding in this
  // cycle, so a second response with the same tag right behind it is caught here and reported as
  // unowned.
  logic r_frees_tag;

  assign r_frees_tag = r_valid_q && r_owned && (r_tag_q == mem_rsp_i.tag);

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
        r_owned  <= rsp_known && (state_q[mem_rsp_i.tag] == TAG_OUTSTANDING) && !r_frees_tag;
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
  logic r_buffer;

  assign r_live   = r_valid_q && r_owned && !r_orphan && !part_flush_i[r_info.part];
  assign r_buffer = r_live && r_info.load && !r_err_q;

  // Unpack the line to the lanes it serves
  always_comb begin
    for (int l = 0; l < WarpSize; l++) begin
      logic [LaneW:0] lane_offset;
      lane_offset = offsets_rd[l*(LaneW+1)+:LaneW+1];
      buf_wr_mask_o[l] = lane_offset[LaneW];
      buf_wr_data_o[l] = r_data_q[lane_offset[LaneW-1:0]*DataW+:DataW];
    end
  end

  // Buffer load data and count store and error lines done as their responses are taken, each in
  // the load-data buffer and the tracker of the tag's sub-core
  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      buf_wr_valid_o[s]   = r_buffer && (r_sub == SubCoreW'(s));
      rsp_done_valid_o[s] = r_live && (!r_info.load || r_err_q) && (r_sub == SubCoreW'(s));
    end
  end

  assign buf_wr_tag_o = r_tag_q;
  assign rsp_done_slot_o = r_info.slot;
  assign rsp_done_entry_o = r_info.entry;
  assign rsp_done_err_o = r_err_q;

  // Move tags through taken, accepted, buffered and freed
  always_comb begin
    state_d  = state_q;
    orphan_d = orphan_q;
    if (take_valid_i) begin
      state_d[take_tag_i]  = TAG_PRESENTED;
      orphan_d[take_tag_i] = 1'b0;
    end
    if (accept_valid_i) begin
      state_d[accept_tag_i]  = TAG_OUTSTANDING;
      orphan_d[accept_tag_i] = accept_orphan_i;
    end
    if (r_valid_q && r_owned) begin
      state_d[r_tag_q] = r_buffer ? TAG_BUFFERED : TAG_FREE;
    end
    for (int s = 0; s < SubCores; s++) begin
      if (release_valid_i[s]) begin
        state_d[release_tag_i[s]] = TAG_FREE;
      end
    end
    for (int t = 0; t < Tags; t++) begin
      if (part_flush_i[info_q[t].part] && (state_q[t] == TAG_OUTSTANDING)) begin
        orphan_d[t] = 1'b1;
      end
    end
  end

  // Count held tags per partition, each partition on its own, with a release from the buffer of
  // every sub-core in one cycle
  part_t [SubCores-1:0] release_part;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      release_part[s] = info_q[release_tag_i[s]].part;
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic taken;
      logic freed;
      logic [TagCountW-1:0] released;
      taken = take_valid_i && (take_part_i == PartW'(p));
      freed = r_valid_q && r_owned && !r_buffer && (r_info.part == PartW'(p));
      released = '0;
      for (int s = 0; s < SubCores; s++) begin
        released += TagCountW'(release_valid_i[s] && (release_part[s] == PartW'(p)));
      end
      held_d[p] = held_q[p] + TagCountW'(taken) - TagCountW'(freed) - released;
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

  // Keep the sub-core of every tag and of the response register, which are 0 with one sub-core
  if (SubCores > 1) begin : g_sub_kept
    subcore_t [Tags-1:0] sub_q;
    subcore_t r_sub_q;

    always_comb begin
      tag_sub_d = sub_q;
      if (take_valid_i) begin
        tag_sub_d[take_tag_i] = take_subcore_i;
      end
    end

    always_ff @(posedge clk_i) begin
      sub_q <= tag_sub_d;
      if (rsp_take) begin
        r_sub_q <= sub_q[mem_rsp_i.tag];
      end
    end

    assign tag_sub = sub_q;
    assign r_sub   = r_sub_q;
  end else begin : g_sub_one
    assign tag_sub   = '0;
    assign tag_sub_d = '0;
    assign r_sub     = '0;
  end

  // Register the buffered flags from the next state, because the load-data buffer's search starts
  // from them and has no time for the state decode. They equal the decode of state_q in every cycle.
  logic [SubCores-1:0][Tags-1:0] buffered_q, buffered_d;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      for (int t = 0; t < Tags; t++) begin
        buffered_d[s][t] = (state_d[t] == TAG_BUFFERED) && (tag_sub_d[t] == SubCoreW'(s));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_q <= '0;
    end else begin
      buffered_q <= buffered_d;
    end
  end

  assign tag_buffered_o = buffered_q;

  // Report tag states and facts to the sender
  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      tag_free_o[t] = (state_q[t] == TAG_FREE);
      for (int s = 0; s < SubCores; s++) begin
        tag_waiting_o[s][t] = info_q[t].load && !orphan_q[t] && (tag_sub[t] == SubCoreW'(s)) &&
                              ((state_q[t] == TAG_PRESENTED) || (state_q[t] == TAG_OUTSTANDING));
      end
      tag_part_o[t] = info_q[t].part;
      tag_slot_o[t] = info_q[t].slot;
      tag_entry_o[t] = info_q[t].entry;
      tag_bank_o[t] = info_q[t].bank;
      tag_row_o[t] = info_q[t].row;
      tag_reclaimed_o[t] = info_q[t].reclaimed;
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
    for (int p = 0; p < NumParts; p++) begin
      part_busy_o[p] = (held_q[p] != '0);
    end
  end

  // Count tags held per partition from the state
  function automatic logic [TagCountW-1:0] tags_of(
      input tag_state_e [Tags-1:0] state, input tag_info_t [Tags-1:0] info, input part_t part);
    logic [TagCountW-1:0] count;
    count = '0;
    for (int t = 0; t < Tags; t++) begin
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
  `KSC_ASSERT(RspAlwaysReady, mem_rsp_ready_o)
  for (genvar s = 0; s < SubCores; s++) begin : g_sub
    `KSC_ASSERT_IF(
        ReleaseOnlyBuffered, release_valid_i[s],
        (state_q[release_tag_i[s]] == TAG_BUFFERED) && (tag_sub[release_tag_i[s]] == SubCoreW'(s)))
    `KSC_ASSERT_IF(ReleaseNotRetaken, release_valid_i[s] && take_valid_i,
                   take_tag_i != release_tag_i[s])
  end
  if (SubCores > 1) begin : g_release_pair
    `KSC_ASSERT_IF(ReleasesDiffer, &release_valid_i, release_tag_i[0] != release_tag_i[1])
  end
  for (genvar t = 0; t < Tags; t++) begin : g_tag
    `KSC_ASSERT_IF(TagSubCoreHeld, $past(state_q[t] != TAG_FREE) && (state_q[t] != TAG_FREE),
                   $stable(tag_sub[t]))
    for (genvar s = 0; s < SubCores; s++) begin : g_buffered
      `KSC_ASSERT(
          BufferedCopyMatches,
          tag_buffered_o[s][t] == ((state_q[t] == TAG_BUFFERED) && (tag_sub[t] == SubCoreW'(s))))
    end
  end
  for (genvar p = 0; p < NumParts; p++) begin : g_check
    `KSC_ASSERT(QuotaKept, held_q[p] <= part_cfg_i[p].tag_quota)
    `KSC_ASSERT(HeldMatchesTags, held_q[p] == tags_of(state_q, info_q, PartW'(p)))
  end

endmodule
