// Memory instruction queues

`include "ksc_assert.svh"

module ksc_mem_queue
  import ksc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Only the partition, pipe and valid bit of an issue take a place
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                                 issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mem_in_t                                mem_in_i,
    input  logic    [    TrkW-1:0]                 mem_in_entry_i,
    input  rank_t                                  rank_i,
    input  logic    [NumParts-1:0]                 part_flush_i,
    input  logic    [NumParts-1:0]                 ctx_free_i,
    output logic    [NumParts-1:0][MemCreditW-1:0] mem_credit_o,
    output logic                                   inst_valid_o,
    output mem_in_t                                inst_o,
    output logic    [    TrkW-1:0]                 inst_entry_o,
    output logic    [NumParts-1:0]                 part_busy_o
);

  localparam int unsigned Places = MemCredits;
  localparam int unsigned PlaceW = (Places > 1) ? $clog2(Places) : 1;
  localparam int unsigned WordW = TrkW + $bits(mem_in_t);
  localparam int unsigned CountW = $clog2(Places + 1);

  // Places of each queue, written at the tail and read at the head
  logic [NumParts-1:0][Places-1:0] used_q, used_d;
  logic [NumParts-1:0][Places-1:0] reclaimed_q;
  logic [NumParts-1:0][PlaceW-1:0] head_q, tail_q;
  logic [NumParts-1:0][MemCreditW-1:0] credit_q, credit_d;
  logic [NumParts-1:0][CountW-1:0] handing_q, handing_d;

  function automatic logic [PlaceW-1:0] next_place(input logic [PlaceW-1:0] place);
    return (place == PlaceW'(Places - 1)) ? '0 : place + 1'b1;
  endfunction

  function automatic logic [CountW-1:0] count_used(input logic [Places-1:0] used);
    logic [CountW-1:0] count;
    count = '0;
    for (int i = 0; i < Places; i++) begin
      count += CountW'(used[i]);
    end
    return count;
  endfunction

  // Write a handed-over instruction at its partition's tail
  logic  in_write;
  logic  in_drop;
  part_t in_part;

  assign in_part  = mem_in_i.meta.part;
  assign in_write = mem_in_i.valid && !part_flush_i[in_part];
  assign in_drop  = mem_in_i.valid && part_flush_i[in_part];

  // Rank the queues by the rank of the cycle before, each by the best class it holds, and skip
  // partitions by the flush of the cycle before. Both arrive late, and an instruction taken in the
  // first cycle of a flush is dropped by the coalescer.
  rank_t rank_q;
  logic [NumParts-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q  <= '0;
      flush_q <= '0;
    end else begin
      rank_q  <= rank_i;
      flush_q <= part_flush_i;
    end
  end

  // Take one queue every two cycles, while its context is free for the cycle after
  logic  pick_q;
  logic  pick_valid;
  part_t pick;

  always_comb begin
    logic [NumParts-1:0] eligible;
    logic [NumParts-1:0][PartW:0] key;
    for (int p = 0; p < NumParts; p++) begin
      eligible[p] = (used_q[p] != '0) && ctx_free_i[p] && !flush_q[p] && !pick_q;
      key[p] = rank_key(rank_q, PartW'(p), ((used_q[p] & ~reclaimed_q[p]) == '0));
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int p = NumParts - 1; p >= 0; p--) begin
      logic wins;
      wins = eligible[p];
      for (int o = 0; o < NumParts; o++) begin
        if ((o != p) && eligible[o] && (key[o] >= key[p]) && ((key[o] > key[p]) || (o < p))) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        pick_valid = 1'b1;
        pick = PartW'(p);
      end
    end
  end

  // Move places and credits
  always_comb begin
    used_d = used_q;
    handing_d = handing_q;
    for (int p = 0; p < NumParts; p++) begin
      logic take;
      logic handed;
      logic leave;
      logic [Places-1:0] staying;
      logic [CountW-1:0] dropped;
      take   = issue_i.valid && (issue_i.inst.pipe == PIPE_MEM) && (issue_i.part == PartW'(p));
      handed = mem_in_i.valid && (in_part == PartW'(p));
      leave  = pick_valid && (pick == PartW'(p));
      if (leave) begin
        used_d[p][head_q[p]] = 1'b0;
      end
      staying = used_d[p];
      dropped = part_flush_i[p] ? count_used(staying) : '0;
      if (in_write && (in_part == PartW'(p))) begin
        used_d[p][tail_q[p]] = 1'b1;
      end
      if (part_flush_i[p]) begin
        used_d[p] = '0;
      end
      handing_d[p] = handing_q[p] + CountW'(take) - CountW'(handed);
      credit_d[p] = credit_q[p] - MemCreditW'(take) + MemCreditW'(leave) +
                    MemCreditW'(in_drop && (in_part == PartW'(p))) + MemCreditW'(dropped);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      reclaimed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      handing_q <= '0;
      credit_q <= '{default: MemCreditW'(MemCredits)};
      pick_q <= 1'b0;
    end else begin
      used_q <= used_d;
      handing_q <= handing_d;
      credit_q <= credit_d;
      pick_q <= pick_valid;
      if (pick_valid) begin
        head_q[pick] <= next_place(head_q[pick]);
      end
      if (in_write) begin
        tail_q[in_part] <= next_place(tail_q[in_part]);
        reclaimed_q[in_part][tail_q[in_part]] <= mem_in_i.meta.reclaimed;
      end
      for (int p = 0; p < NumParts; p++) begin
        if (part_flush_i[p]) begin
          head_q[p] <= '0;
          tail_q[p] <= '0;
        end
      end
    end
  end

  assign mem_credit_o = credit_q;

  // Hold whole instructions in registers, one row of places per partition. The twelve places are
  // too few for a macro and too wide for a register array of the wrapper. The place is chosen by
  // comparing with each index, because a place number past the last place must select nothing.
  logic [NumParts-1:0][Places-1:0][WordW-1:0] place_q;
  logic [WordW-1:0] place_rd;
  logic [WordW-1:0] read_q;

  always_comb begin
    place_rd = '0;
    for (int i = 0; i < Places; i++) begin
      if (head_q[pick] == PlaceW'(i)) begin
        place_rd = place_q[pick][i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Places; i++) begin
      if (in_write && (tail_q[in_part] == PlaceW'(i))) begin
        place_q[in_part][i] <= {mem_in_entry_i, mem_in_i};
      end
    end
    if (pick_valid) begin
      read_q <= place_rd;
    end
  end

  // Present the instruction read in the cycle before
  always_comb begin
    inst_o = read_q[$bits(mem_in_t)-1:0];
    inst_o.valid = pick_q;
  end

  assign inst_valid_o = pick_q;
  assign inst_entry_o = read_q[WordW-1-:TrkW];

  // Report partitions with a place not free
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_busy_o[p] = (credit_q[p] != MemCreditW'(MemCredits));
    end
  end

  // Check the places
  `KSC_ASSERT_IF(QueueWriteHasRoom, in_write, !used_q[in_part][tail_q[in_part]])
  `KSC_ASSERT_IF(PickHasInstruction, pick_valid, used_q[pick][head_q[pick]])
  `KSC_ASSERT_IF(PlaceReadInRange, pick_valid, 32'(head_q[pick]) < Places)
  `KSC_ASSERT_IF(PlaceWriteInRange, in_write, 32'(tail_q[in_part]) < Places)
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    `KSC_ASSERT(CreditConserved, 32'(credit_q[p]) + 32'(count_used(used_q[p]
                )) + 32'(handing_q[p]) == MemCredits)
    `KSC_ASSERT_IF(IssueHasCredit,
                   issue_i.valid && (issue_i.inst.pipe == PIPE_MEM) && (issue_i.part == PartW'(p)),
                   credit_q[p] != '0)
    `KSC_ASSERT_IF(HandOverWasIssued, mem_in_i.valid && (in_part == PartW'(p)), handing_q[p] != '0)
  end

endmodule
