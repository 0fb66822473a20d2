// Memory address generation and coalescing

`include "ksc_assert.svh"

module ksc_mem_coalescer
  import ksc_pkg::*;
#(
    parameter int unsigned Tags     = NumMemTags,
    parameter int unsigned SubCores = 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      inst_valid_i,
    // The valid bit of the instruction is carried by inst_valid_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_in_t                                   inst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    TrkW-1:0]                inst_entry_i,
    input  subcore_t                                  inst_subcore_i,
    input  rank_t       [SubCores-1:0]                rank_i,
    input  part_cfg_t   [NumParts-1:0]                part_cfg_i,
    input  logic        [NumParts-1:0]                part_flush_i,
    input  logic        [NumParts-1:0][TagCountW-1:0] held_i,
    input  logic        [    Tags-1:0]                tag_free_i,
    input  logic                                      req_enable_i,
    output logic                                      mem_req_valid_o,
    output mem_req_t                                  mem_req_o,
    input  logic                                      mem_req_ready_i,
    output logic        [SubCores-1:0]                done_valid_o,
    output slot_t                                     done_slot_o,
    output logic        [    TrkW-1:0]                done_entry_o,
    output trap_cause_e                               done_cause_o,
    output logic        [SubCores-1:0]                line_valid_o,
    output slot_t                                     line_slot_o,
    output logic        [    TrkW-1:0]                line_entry_o,
    output logic                                      line_last_o,
    output logic                                      take_valid_o,
    output logic        [ MemTagW-1:0]                take_tag_o,
    output part_t                                     take_part_o,
    output subcore_t                                  take_subcore_o,
    output slot_t                                     take_slot_o,
    output logic        [    TrkW-1:0]                take_entry_o,
    output logic                                      take_load_o,
    output logic        [   BankW-1:0]                take_bank_o,
    output logic        [    RowW-1:0]                take_row_o,
    output logic                                      take_reclaimed_o,
    output mask_t                                     take_lanes_o,
    output logic        [WarpSize-1:0][    LaneW-1:0] take_offsets_o,
    output logic                                      accept_valid_o,
    output logic        [ MemTagW-1:0]                accept_tag_o,
    output logic                                      accept_orphan_o,
    output logic        [NumParts-1:0]                ctx_free_o,
    output logic        [NumParts-1:0]                ctx_free_next_o,
    output logic        [NumParts-1:0]                part_busy_o
);

  import ksc_isa_pkg::*;

  localparam int unsigned LineOffW = $clog2(LineBytes);
  localparam int unsigned WordOffW = $clog2(LineWords);
  localparam int unsigned ByteOffW = LineOffW - WordOffW;
  localparam int unsigned WordBytes = DataW / 8;

  // Context states
  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_GEN_HI,
    CTX_COAL
  } ctx_state_e;

  // One memory instruction being coalesced
  typedef struct packed {
    subcore_t         subcore;
    slot_t            slot;
    logic [TrkW-1:0]  entry;
    logic             reclaimed;
    logic [BankW-1:0] dst_bank;
    logic [RowW-1:0]  dst_row;
    logic             store;
    logic             shared;
    trap_cause_e      trap;
    mask_t            mask;
  } ctx_info_t;

  ctx_state_e [NumParts-1:0] state_q, state_d;
  ctx_info_t [NumParts-1:0] info_q;
  mask_t [NumParts-1:0] remaining_q, remaining_d;
  logic [NumParts-1:0] misaligned_q, misaligned_d;
  warp_data_t [NumParts-1:0] addr_q;
  warp_data_t [NumParts-1:0] data_q;

  // Facts of the instruction that a gathered line carries to stage B
  typedef struct packed {
    subcore_t         subcore;
    slot_t            slot;
    logic [TrkW-1:0]  entry;
    logic             reclaimed;
    logic [BankW-1:0] dst_bank;
    logic [RowW-1:0]  dst_row;
    logic             store;
    logic             shared;
  } line_info_t;

  // One gathered line waiting for a tag, with the lane offsets and store data of its context, so
  // that the context can take its next instruction once its last line is gathered
  typedef struct packed {
    part_t                          ctx;
    mask_t                          lanes;
    logic [LineAddrW-1:0]           line;
    line_info_t                     info;
    logic [WarpSize-1:0][LaneW-1:0] offsets;
    warp_data_t                     data;
  } line_t;

  // Stage B queue of two lines, the head at index 0
  localparam int unsigned BDepth = 2;
  line_t [BDepth-1:0] bq_q, bq_d;
  logic [BDepth-1:0] bq_valid_q, bq_valid_d;
  logic b_head;
  part_t b_ctx;
  mask_t b_lanes;
  logic [LineAddrW-1:0] b_line;

  assign b_head  = bq_valid_q[0];
  assign b_ctx   = bq_q[0].ctx;
  assign b_lanes = bq_q[0].lanes;
  assign b_line  = bq_q[0].line;

  // Presented request
  logic req_valid_q;
  logic req_orphan_q;
  mem_req_t req_q;

  // Feed the adders from the queue's read register, which holds the instruction for both halves
  logic agu_hi_q;
  logic gen_lo_any;
  logic gen_hi_any;
  part_t gen_ctx;
  part_t hi_ctx_q;
  logic [ImmW-1:0] agu_imm;
  half_data_t agu_addr;
  half_mask_t agu_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agu_hi_q <= 1'b0;
    end else begin
      agu_hi_q <= inst_valid_i && !part_flush_i[inst_i.meta.part];
    end
  end

  // Keep the context and operands of the high half from the low half's cycle, so that the high
  // half starts from registers instead of the instruction port
  half_data_t hi_addr_q;
  half_mask_t hi_mask_q;
  logic [ImmW-1:0] imm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_ctx_q <= '0;
    end else if (gen_lo_any) begin
      hi_ctx_q <= gen_ctx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_lo_any) begin
      hi_addr_q <= inst_i.addr[WarpSize-1:HalfLanes];
      hi_mask_q <= inst_i.mask[WarpSize-1:HalfLanes];
      imm_q <= inst_i.imm;
    end
  end

  assign gen_lo_any = inst_valid_i;
  assign gen_hi_any = agu_hi_q;
  assign gen_ctx = inst_i.meta.part;
  assign agu_imm = agu_hi_q ? imm_q : inst_i.imm;
  assign agu_addr = agu_hi_q ? hi_addr_q : inst_i.addr[HalfLanes-1:0];
  assign agu_mask = agu_hi_q ? hi_mask_q : inst_i.mask[HalfLanes-1:0];

  // Add the offset
  // Each sum is built from two half-width adders with the upper half computed for both carries,
  // because a full-width ripple adder was mapped too slow.
  localparam int unsigned SumHalfW = DataW / 2;

  half_data_t gen_sum;

  always_comb begin
    for (int l = 0; l < HalfLanes; l++) begin
      logic [  SumHalfW:0] low;
      logic [SumHalfW-1:0] high_plain;
      logic [SumHalfW-1:0] high_carry;
      low = {1'b0, agu_addr[l][SumHalfW-1:0]} + {1'b0, agu_imm[SumHalfW-1:0]};
      high_plain = agu_addr[l][DataW-1:SumHalfW] + agu_imm[ImmW-1:SumHalfW];
      high_carry = agu_addr[l][DataW-1:SumHalfW] + agu_imm[ImmW-1:SumHalfW] + 1'b1;
      gen_sum[l] = {low[SumHalfW] ? high_carry : high_plain, low[SumHalfW-1:0]};
    end
  end

  // Check the alignment of every lane while the low half is summed. Only the byte offset of the
  // sum decides it, so the high half's finish does not wait for its adders.
  mask_t gen_misaligned;

  always_comb begin
    for (int l = 0; l < WarpSize; l++) begin
      logic [ByteOffW-1:0] byte_sum;
      byte_sum = inst_i.addr[l][ByteOffW-1:0] + inst_i.imm[ByteOffW-1:0];
      gen_misaligned[l] = inst_i.mask[l] && (byte_sum != '0);
    end
  end

  // Note an instruction whose active lanes all fall in one line. A lane's line is its own line
  // plus the line of imm plus the carry out of the offset, and imm is the same for every lane, so
  // the lines are equal exactly when the own lines plus the carries are. These keys need no adder
  // and no operand select. The keys of the active lanes are equal exactly when their AND and their
  // OR agree, which avoids a search for the lowest lane.
  function automatic logic [LineAddrW-1:0] line_key(input logic [DataW-1:0] addr,
                                                    input logic [LineOffW-1:0] imm_offset);
    logic [LineOffW:0] offset_sum;
    offset_sum = {1'b0, addr[LineOffW-1:0]} + {1'b0, imm_offset};
    return addr[DataW-1:LineOffW] + LineAddrW'(offset_sum[LineOffW]);
  endfunction

  logic [LineAddrW-1:0] lo_key_and;
  logic [LineAddrW-1:0] lo_key_or;
  logic [LineAddrW-1:0] lo_key_and_q;
  logic [LineAddrW-1:0] lo_key_or_q;
  logic [LineAddrW-1:0] hi_key_and;
  logic [LineAddrW-1:0] hi_key_or;
  logic [ NumParts-1:0] one_line_q;

  // Take the low half's keys from the instruction port and the high half's from the registers
  // that the low half loads
  always_comb begin
    lo_key_and = '1;
    lo_key_or  = '0;
    hi_key_and = '1;
    hi_key_or  = '0;
    for (int l = 0; l < HalfLanes; l++) begin
      logic [LineAddrW-1:0] lo_key;
      logic [LineAddrW-1:0] hi_key;
      lo_key = line_key(inst_i.addr[l], inst_i.imm[LineOffW-1:0]);
      hi_key = line_key(hi_addr_q[l], imm_q[LineOffW-1:0]);
      if (inst_i.mask[l]) begin
        lo_key_and &= lo_key;
        lo_key_or |= lo_key;
      end
      if (hi_mask_q[l]) begin
        hi_key_and &= hi_key;
        hi_key_or |= hi_key;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_lo_any) begin
      lo_key_and_q <= lo_key_and;
      lo_key_or_q  <= lo_key_or;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_line_q <= '0;
    end else if (gen_hi_any) begin
      one_line_q[hi_ctx_q] <= ((lo_key_and_q & hi_key_and) == (lo_key_or_q | hi_key_or));
    end
  end

  // Check the keys against the summed lines of each half
  logic [LineAddrW-1:0] half_and;
  logic [LineAddrW-1:0] half_or;

  always_comb begin
    half_and = '1;
    half_or  = '0;
    for (int l = 0; l < HalfLanes; l++) begin
      if (agu_mask[l]) begin
        half_and &= gen_sum[l][DataW-1:LineOffW];
        half_or |= gen_sum[l][DataW-1:LineOffW];
      end
    end
  end

  // Note from the raw addresses, while the low half is summed, that the active lanes share one
  // line. A lane's line is its own line plus the line of imm plus the carry out of the offset, so
  // equal lines and equal carries suffice. Lanes that only meet after the add are not noted.
  logic [LineAddrW-1:0] raw_and;
  logic [LineAddrW-1:0] raw_or;
  logic carry_and;
  logic carry_or;
  logic early_one_q;

  always_comb begin
    raw_and = '1;
    raw_or = '0;
    carry_and = 1'b1;
    carry_or = 1'b0;
    for (int l = 0; l < WarpSize; l++) begin
      logic [LineOffW:0] offset_sum;
      offset_sum = {1'b0, inst_i.addr[l][LineOffW-1:0]} + {1'b0, inst_i.imm[LineOffW-1:0]};
      if (inst_i.mask[l]) begin
        raw_and &= inst_i.addr[l][DataW-1:LineOffW];
        raw_or |= inst_i.addr[l][DataW-1:LineOffW];
        carry_and &= offset_sum[LineOffW];
        carry_or |= offset_sum[LineOffW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_one_q <= 1'b0;
    end else if (gen_lo_any) begin
      early_one_q <= (raw_and == raw_or) && (carry_and == carry_or);
    end
  end

  // Pick one context for the next line, by rank then age
  logic [NumParts-1:0][NumParts-1:0] ctx_older;
  logic [NumParts-1:0] eligible;
  logic [NumParts-1:0][PartW:0] ctx_key;
  logic pick_valid;
  part_t pick;
  logic b_advance;
  logic [BDepth-1:0] b_drop;
  logic req_free;
  logic tag_any;
  logic [MemTagW-1:0] tag_pick;

  // Give an in-budget line the lowest free tag and a reclaimed line the highest. The sum of the
  // quotas is at most the number of tags, so the tags of in-budget lines stay those they would
  // take without reclaimed work, and the sender's order by tag number does not change.
  logic [MemTagW-1:0] low_tag;
  logic [MemTagW-1:0] high_tag;

  always_comb begin
    low_tag = '0;
    for (int t = Tags - 1; t >= 0; t--) begin
      if (tag_free_i[t]) begin
        low_tag = MemTagW'(t);
      end
    end
    high_tag = '0;
    for (int t = 0; t < Tags; t++) begin
      if (tag_free_i[t]) begin
        high_tag = MemTagW'(t);
      end
    end
    tag_any  = |tag_free_i;
    tag_pick = bq_q[0].info.reclaimed ? high_tag : low_tag;
  end

  assign req_free = !req_valid_q || mem_req_ready_i;

  // Drop queued lines of a flushed partition
  always_comb begin
    for (int i = 0; i < BDepth; i++) begin
      b_drop[i] = bq_valid_q[i] && part_flush_i[bq_q[i].ctx];
    end
  end

  assign b_advance = b_head && !b_drop[0] && req_free && tag_any && req_enable_i;

  // Hold the quotas in flops, because they change only while a partition is disabled
  logic [NumParts-1:0][TagCountW-1:0] quota_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        quota_q[p] <= part_cfg_i[p].tag_quota;
      end
    end
  end

  // Order contexts by the rank of the cycle before. The rank arrives late from the scheduler,
  // and a one-cycle lag only delays a change of line order.
  rank_t [SubCores-1:0] rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else begin
      rank_q <= rank_i;
    end
  end

  // Keep the pick independent of the memory handshake: a line is queued only while the
  // queue has room at the start of the cycle. Two entries still give one line per cycle.
  // The pick also ignores part_flush_i, which arrives late. A flushed context is idle from
  // the next cycle, and a line picked in the first cycle of a flush is dropped at the end.
  logic [NumParts-1:0] tag_room;

  // Hold reclaimed contexts out of stage A while an in-budget context reports itself free a cycle
  // early. Its line then finds room in stage B in the next cycle, whatever the request port does.
  logic budget_ends_next;

  // Rank each context in the rank of the sub-core whose instruction it holds. A partition that
  // ranks first in both sub-cores therefore wins whichever sub-core its instruction came from,
  // and equal keys of the two sub-cores go to the older context.
  rank_t [NumParts-1:0] ctx_rank;

  subcore_t [NumParts-1:0] ctx_sub;

  if (SubCores > 1) begin : g_ctx_rank
    always_comb begin
      for (int p = 0; p < NumParts; p++) begin
        ctx_sub[p]  = info_q[p].subcore;
        ctx_rank[p] = rank_q[info_q[p].subcore];
      end
    end
  end else begin : g_ctx_rank_one
    always_comb begin
      for (int p = 0; p < NumParts; p++) begin
        ctx_sub[p]  = '0;
        ctx_rank[p] = rank_q[0];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [TagCountW:0] claimed;
      claimed = {1'b0, held_i[p]};
      for (int i = 0; i < BDepth; i++) begin
        claimed += (TagCountW + 1)'(bq_valid_q[i] && (bq_q[i].ctx == PartW'(p)));
      end
      tag_room[p] = (claimed < {1'b0, quota_q[p]});
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      eligible[p] = (state_q[p] == CTX_COAL) && (remaining_q[p] != '0) && tag_room[p] &&
                    !bq_valid_q[BDepth-1] && !(info_q[p].reclaimed && budget_ends_next);
      ctx_key[p] = rank_key(ctx_rank[p], PartW'(p), info_q[p].reclaimed);
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int p = 0; p < NumParts; p++) begin
      logic wins;
      wins = eligible[p];
      for (int q = 0; q < NumParts; q++) begin
        if (q != p && eligible[q] &&
            ((ctx_key[q] > ctx_key[p]) || ((ctx_key[q] == ctx_key[p]) && ctx_older[q][p]))) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        pick_valid = 1'b1;
        pick = PartW'(p);
      end
    end
  end

  ksc_age_matrix #(
      .N(NumParts)
  ) u_ctx_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(gen_lo_any),
      .alloc_idx_i  (gen_ctx),
      .older_o      (ctx_older)
  );

  // Gather every remaining lane in the line of the lowest one, for every context at once, so
  // that the pick only selects among finished results
  logic [NumParts-1:0][LineAddrW-1:0] ctx_line;
  mask_t [NumParts-1:0] ctx_lanes;
  logic [NumParts-1:0] ctx_last;
  logic [LineAddrW-1:0] lead_line;
  mask_t pick_lanes;

  // Find the line of the lowest remaining lane in a balanced tree, which is faster than a
  // priority chain over the lanes
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [WarpSize-1:0] any;
      logic [WarpSize-1:0][LineAddrW-1:0] line;
      any = remaining_q[p];
      for (int l = 0; l < WarpSize; l++) begin
        line[l] = addr_q[p][l][DataW-1:LineOffW];
      end
      for (int level = 0; level < LaneW; level++) begin
        for (int i = 0; i < (WarpSize >> (level + 1)); i++) begin
          line[i] = any[2*i] ? line[2*i] : line[2*i+1];
          any[i]  = any[2*i] || any[2*i+1];
        end
      end
      ctx_line[p] = line[0];
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int l = 0; l < WarpSize; l++) begin
        ctx_lanes[p][l] = remaining_q[p][l] && (addr_q[p][l][DataW-1:LineOffW] == ctx_line[p]);
      end
      ctx_last[p] = ((remaining_q[p] & ~ctx_lanes[p]) == '0);
    end
  end

  assign lead_line  = ctx_line[pick];
  assign pick_lanes = ctx_lanes[pick];

  // Copy what stage B needs from the picked context
  logic [WarpSize-1:0][LaneW-1:0] pick_offsets;
  line_info_t pick_info;

  always_comb begin
    for (int l = 0; l < WarpSize; l++) begin
      pick_offsets[l] = addr_q[pick][l][LineOffW-1:ByteOffW];
    end
    pick_info = '{
        subcore: info_q[pick].subcore,
        slot: info_q[pick].slot,
        entry: info_q[pick].entry,
        reclaimed: info_q[pick].reclaimed,
        dst_bank: info_q[pick].dst_bank,
        dst_row: info_q[pick].dst_row,
        store: info_q[pick].store,
        shared: info_q[pick].shared
    };
  end

  // Advance context state
  logic done_valid;

  always_comb begin
    state_d = state_q;
    remaining_d = remaining_q;
    misaligned_d = misaligned_q;
    done_valid = 1'b0;
    done_slot_o = info_q[hi_ctx_q].slot;
    done_entry_o = info_q[hi_ctx_q].entry;
    done_cause_o = TRAP_NONE;

    // Finish without a request on a trap, a misaligned lane or an empty mask
    if (gen_hi_any) begin
      if ((info_q[hi_ctx_q].trap != TRAP_NONE) || misaligned_q[hi_ctx_q] ||
          (info_q[hi_ctx_q].mask == '0)) begin
        state_d[hi_ctx_q] = CTX_IDLE;
        done_valid = 1'b1;
        if (info_q[hi_ctx_q].trap != TRAP_NONE) begin
          done_cause_o = info_q[hi_ctx_q].trap;
        end else if (misaligned_q[hi_ctx_q]) begin
          done_cause_o = TRAP_MISALIGNED;
        end
      end else begin
        state_d[hi_ctx_q] = CTX_COAL;
        remaining_d[hi_ctx_q] = info_q[hi_ctx_q].mask;
      end
    end

    for (int p = 0; p < NumParts; p++) begin
      if (pick_valid && (pick == PartW'(p))) begin
        remaining_d[p] = remaining_q[p] & ~ctx_lanes[p];
        if (ctx_last[p]) begin
          state_d[p] = CTX_IDLE;
        end
      end
    end

    // Start the next instruction, which may enter as the last line of the one before leaves
    if (gen_lo_any) begin
      state_d[gen_ctx] = CTX_GEN_HI;
      misaligned_d[gen_ctx] = |gen_misaligned;
    end

    // Drop the work of a flushed partition
    for (int p = 0; p < NumParts; p++) begin
      if (part_flush_i[p]) begin
        state_d[p] = CTX_IDLE;
      end
    end
    if (gen_hi_any && part_flush_i[hi_ctx_q]) begin
      done_valid = 1'b0;
    end
  end

  // Send the finish to the tracker of the instruction's sub-core
  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      done_valid_o[s] = done_valid && (ctx_sub[hi_ctx_q] == SubCoreW'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: CTX_IDLE};
      remaining_q <= '0;
      misaligned_q <= '0;
    end else begin
      state_q <= state_d;
      remaining_q <= remaining_d;
      misaligned_q <= misaligned_d;
    end
  end

  // Load a context and write the summed addresses back in place
  always_ff @(posedge clk_i) begin
    if (gen_lo_any) begin
      addr_q[gen_ctx][HalfLanes-1:0] <= gen_sum;
    end
    if (gen_hi_any) begin
      addr_q[hi_ctx_q][WarpSize-1:HalfLanes] <= gen_sum;
    end
    if (gen_lo_any && !part_flush_i[gen_ctx]) begin
      info_q[gen_ctx] <= '{
          subcore: inst_subcore_i,
          slot: inst_i.meta.slot,
          entry: inst_entry_i,
          reclaimed: inst_i.meta.reclaimed,
          dst_bank: inst_i.meta.dst_bank,
          dst_row: inst_i.meta.dst_row,
          store: (inst_i.opcode == OP_STG) || (inst_i.opcode == OP_STS),
          shared: (inst_i.opcode == OP_LDS) || (inst_i.opcode == OP_STS),
          trap: inst_i.meta.trap,
          mask: inst_i.mask
      };
      data_q[gen_ctx] <= inst_i.data;
    end
  end

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      line_valid_o[s] = pick_valid && !part_flush_i[pick] && (ctx_sub[pick] == SubCoreW'(s));
    end
  end

  assign line_slot_o  = info_q[pick].slot;
  assign line_entry_o = info_q[pick].entry;
  assign line_last_o  = ctx_last[pick];

  // Drop, advance and append stage B lines
  always_comb begin
    logic [BDepth-1:0] keep;
    int fill;
    keep = bq_valid_q & ~b_drop;
    keep[0] = keep[0] && !b_advance;
    bq_d = bq_q;
    bq_valid_d = '0;
    fill = 0;
    for (int i = 0; i < BDepth; i++) begin
      if (keep[i]) begin
        bq_d[fill] = bq_q[i];
        bq_valid_d[fill] = 1'b1;
        fill++;
      end
    end
    if (pick_valid) begin
      bq_d[fill] = '{
          ctx: pick,
          lanes: pick_lanes,
          line: lead_line,
          info: pick_info,
          offsets: pick_offsets,
          data: data_q[pick]
      };
      bq_valid_d[fill] = !part_flush_i[pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_q <= '0;
      bq_valid_q <= '0;
    end else begin
      bq_q <= bq_d;
      bq_valid_q <= bq_valid_d;
    end
  end

  // Route lanes to line words, the highest lane winning a shared word
  logic [WarpSize-1:0][LaneW-1:0] b_offsets;
  line_info_t b_info;
  logic [LineBytes-1:0] b_be;
  logic [LineWords-1:0][DataW-1:0] b_data;

  assign b_offsets = bq_q[0].offsets;
  assign b_info = bq_q[0].info;

  always_comb begin
    for (int w = 0; w < LineWords; w++) begin
      logic hit;
      hit = 1'b0;
      b_data[w] = '0;
      for (int l = 0; l < WarpSize; l++) begin
        if (b_lanes[l] && (b_offsets[l] == WordOffW'(w))) begin
          hit = 1'b1;
          b_data[w] = bq_q[0].data[l];
        end
      end
      b_be[w*WordBytes+:WordBytes] = {WordBytes{hit}};
      if (!b_info.store) begin
        b_data[w] = '0;
      end
    end
  end

  // Present the request until it is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_orphan_q <= 1'b0;
      req_q <= '0;
    end else begin
      if (b_advance) begin
        req_valid_q <= 1'b1;
        req_orphan_q <= 1'b0;
        req_q <= '{
            line: b_line,
            shared: b_info.shared,
            write: b_info.store,
            be: b_be,
            data: b_data,
            tag: tag_pick,
            part: b_ctx
        };
      end else begin
        if (mem_req_ready_i) begin
          req_valid_q <= 1'b0;
        end
        if (req_valid_q && part_flush_i[req_q.part]) begin
          req_orphan_q <= 1'b1;
        end
      end
    end
  end

  assign mem_req_valid_o = req_valid_q;
  assign mem_req_o = req_q;

  // Record the tag as the line enters the request register
  assign take_valid_o = b_advance;
  assign take_tag_o = tag_pick;
  assign take_part_o = b_ctx;
  assign take_subcore_o = (SubCores > 1) ? b_info.subcore : '0;
  assign take_slot_o = b_info.slot;
  assign take_entry_o = b_info.entry;
  assign take_load_o = !b_info.store;
  assign take_bank_o = b_info.dst_bank;
  assign take_row_o = b_info.dst_row;
  assign take_reclaimed_o = b_info.reclaimed;
  assign take_lanes_o = b_lanes;
  assign take_offsets_o = b_offsets;

  assign accept_valid_o = req_valid_q && mem_req_ready_i;
  assign accept_tag_o = req_q.tag;
  assign accept_orphan_o = req_orphan_q || part_flush_i[req_q.part];

  // Report contexts free for the next instruction in the cycle after. A context whose whole
  // instruction is one line and that alone can send a line this cycle is certain to finish, so
  // its partition's next instruction can overlap the gather.
  // A one-line instruction in its high half is free one cycle earlier when no other context has
  // lines, stage B has room and the partition has a tag in its quota. Stage A then has no other
  // choice in the next cycle, so the line leaves as the next instruction's low half enters.
  // An in-budget context ignores reclaimed contexts in both rules, because stage A ranks it above
  // them, so reclaimed work never holds an in-budget context busy.
  logic [NumParts-1:0] ctx_coal;
  logic [NumParts-1:0] ctx_reclaimed;
  logic [NumParts-1:0] ends_next;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ctx_coal[p] = (state_q[p] == CTX_COAL);
      ctx_reclaimed[p] = info_q[p].reclaimed;
    end
    for (int p = 0; p < NumParts; p++) begin
      logic [NumParts-1:0] rivals;
      rivals = ctx_reclaimed[p] ? {NumParts{1'b1}} : ~ctx_reclaimed;
      ends_next[p] = agu_hi_q && (hi_ctx_q == PartW'(p)) && early_one_q &&
                     ((ctx_coal & rivals) == '0) && !bq_valid_q[BDepth-1] && tag_room[p];
    end
    budget_ends_next = |(ends_next & ~ctx_reclaimed);
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [NumParts-1:0] rivals;
      rivals = ctx_reclaimed[p] ? {NumParts{1'b1}} : ~ctx_reclaimed;
      ctx_free_o[p] = (state_q[p] == CTX_IDLE) ||
                      (one_line_q[p] && ((eligible & rivals) == NumParts'(1 << p))) ||
                      ends_next[p];
    end
  end

  // Tell the queue which contexts may be free in the next cycle, from registers alone, so that no
  // path runs from an input of the coalescer to this output. An instruction enters a context only
  // in the cycle after the queue saw it free, when it is idle or gathering its last line, and both
  // count as free here, so the entry need not be seen. A context with its last line left counts as
  // free whether stage A picks it now or not. Every context that ctx_free_o will report is among
  // these. A flush is left out, because a flushed partition's queue cannot be taken in the next
  // cycle anyway.
  logic [NumParts-1:0] ctx_one_left;

  // Find the contexts whose remaining lanes lie in one line by the AND and the OR of their lines,
  // which is shorter than the lowest lane's line and a compare
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [LineAddrW-1:0] left_and;
      logic [LineAddrW-1:0] left_or;
      left_and = '1;
      left_or  = '0;
      for (int l = 0; l < WarpSize; l++) begin
        if (remaining_q[p][l]) begin
          left_and &= addr_q[p][l][DataW-1:LineOffW];
          left_or |= addr_q[p][l][DataW-1:LineOffW];
        end
      end
      ctx_one_left[p] = (remaining_q[p] == '0) || (left_and == left_or);
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic high_here;
      logic one_line_next;
      logic coal_next;
      high_here = gen_hi_any && (hi_ctx_q == PartW'(p));
      one_line_next = high_here ? ((lo_key_and_q & hi_key_and) == (lo_key_or_q | hi_key_or)) :
                                  one_line_q[p];
      coal_next = (high_here && (info_q[p].trap == TRAP_NONE) && !misaligned_q[p] &&
                   (info_q[p].mask != '0)) ||
                  ((state_q[p] == CTX_COAL) && !ctx_one_left[p]);
      ctx_free_next_o[p] = (coal_next && one_line_next) ||
                           (!coal_next && ((state_q[p] != CTX_GEN_HI) || high_here));
    end
  end

  // Report partitions with coalescing work or a presented request
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_busy_o[p] = (state_q[p] != CTX_IDLE) || (req_valid_q && (req_q.part == PartW'(p)));
      for (int i = 0; i < BDepth; i++) begin
        part_busy_o[p] |= bq_valid_q[i] && (bq_q[i].ctx == PartW'(p));
      end
    end
  end

  // Check the context protocol
  logic gen_into_last;

  assign gen_into_last = (state_q[gen_ctx] == CTX_COAL) && pick_valid && (pick == gen_ctx) &&
                         ctx_last[gen_ctx];

  `KSC_ASSERT_IF(InToIdleContext, gen_lo_any && !part_flush_i[gen_ctx],
                 (state_q[gen_ctx] == CTX_IDLE) || gen_into_last)
  for (genvar p = 0; p < NumParts; p++) begin : g_ctx
    `KSC_ASSERT_IF(OneLineFinishes, ctx_free_o[p] && (state_q[p] == CTX_COAL),
                   pick_valid && (pick == PartW'(p)) && ctx_last[p])
    `KSC_ASSERT_IF(EarlyOneLine, ends_next[p] && gen_hi_any && !part_flush_i[p],
                   (lo_key_and_q & hi_key_and) == (lo_key_or_q | hi_key_or))
  end
  // Check that the look-ahead foresaw every free context of an unflushed partition
`ifdef KSC_ASSERTIONS_ON
  logic [NumParts-1:0] free_next_q;
  logic [NumParts-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_next_q <= '1;
      flush_q <= '0;
    end else begin
      free_next_q <= ctx_free_next_o;
      flush_q <= part_flush_i;
    end
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_foresee
    `KSC_ASSERT_IF(FreeForeseen, ctx_free_o[p] && !flush_q[p], free_next_q[p])
  end
`endif
  `KSC_ASSERT_IF(LowKeysMatchSums, gen_lo_any, (lo_key_and == lo_key_or) == (half_and == half_or))
  `KSC_ASSERT_IF(HighKeysMatchSums, gen_hi_any, (hi_key_and == hi_key_or) == (half_and == half_or))
  `KSC_ASSERT_IF(AdderHighMatchesState, gen_hi_any && !part_flush_i[gen_ctx],
                 state_q[gen_ctx] == CTX_GEN_HI)
  `KSC_ASSERT_IF(InWhileAddersFree, gen_lo_any, !gen_hi_any)
  `KSC_ASSERT_IF(HighHalfSameInstruction, gen_hi_any, (gen_ctx == hi_ctx_q) && $stable(inst_i.addr)
                 && $stable(inst_i.mask) && $stable(inst_i.imm))
  `KSC_ASSERT_HANDSHAKE(RequestStable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `KSC_ASSERT_IF(RequestHasLanes, b_advance, b_lanes != '0)
  `KSC_ASSERT_IF(TakeFreeTag, b_advance, tag_free_i[tag_pick])
  `KSC_ASSERT(OneLeftMatchesLast, ctx_one_left == ctx_last)
  `KSC_ASSERT_IF(NoRequestBeforeIdle, mem_req_valid_o, req_enable_i)

endmodule
