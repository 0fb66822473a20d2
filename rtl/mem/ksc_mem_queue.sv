// Memory instruction queues

`include "ksc_assert.svh"

module ksc_mem_queue
  import ksc_pkg::*;
#(
    parameter int unsigned SubCores = 1
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Only the partition, pipe and valid bit of an issue take a place
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t  [SubCores-1:0]                                 issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mem_in_t [SubCores-1:0]                                 mem_in_i,
    input  logic    [SubCores-1:0][    TrkW-1:0]                   mem_in_entry_i,
    input  rank_t   [SubCores-1:0]                                 rank_i,
    input  logic    [NumParts-1:0]                                 part_flush_i,
    input  logic    [NumParts-1:0]                                 ctx_free_i,
    input  logic    [NumParts-1:0]                                 ctx_free_next_i,
    output logic    [SubCores-1:0][NumParts-1:0][MemCreditW-1:0]   mem_credit_o,
    output logic                                                   inst_valid_o,
    output mem_in_t                                                inst_o,
    output logic    [    TrkW-1:0]                                 inst_entry_o,
    output subcore_t                                               inst_subcore_o,
    output logic    [NumParts-1:0]                                 part_busy_o
);

  localparam int unsigned Places = MemCredits;
  localparam int unsigned PlaceW = (Places > 1) ? $clog2(Places) : 1;
  localparam int unsigned WordW = TrkW + $bits(mem_in_t);
  localparam int unsigned CountW = $clog2(Places + 1);

  // Places of each queue, one queue per sub-core and partition, written at the tail and read at
  // the head
  logic [SubCores-1:0][NumParts-1:0][Places-1:0] used_q, used_d;
  logic [SubCores-1:0][NumParts-1:0][Places-1:0] reclaimed_q;
  logic [SubCores-1:0][NumParts-1:0][PlaceW-1:0] head_q, tail_q;
  logic [SubCores-1:0][NumParts-1:0][MemCreditW-1:0] credit_q, credit_d;
  logic [SubCores-1:0][NumParts-1:0][CountW-1:0] handing_q, handing_d;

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

  // Write each sub-core's handed-over instruction at its partition's tail
  logic  [SubCores-1:0] in_write;
  logic  [SubCores-1:0] in_drop;
  part_t [SubCores-1:0] in_part;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      in_part[s]  = mem_in_i[s].meta.part;
      in_write[s] = mem_in_i[s].valid && !part_flush_i[in_part[s]];
      in_drop[s]  = mem_in_i[s].valid && part_flush_i[in_part[s]];
    end
  end

  // Rank the queues by the rank of the cycle before, each by the best class it holds, and skip
  // partitions by the flush of the cycle before. Both arrive late, and an instruction taken in the
  // first cycle of a flush is dropped by the coalescer.
  rank_t [SubCores-1:0] rank_q;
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

  // Find the queues that could be taken in the next cycle for an in-budget instruction. A queue
  // holds one from the cycle after its hand-off, and its context may be free then by the
  // coalescer's look-ahead. A flush now only makes a queue ineligible, so it is left out.
  logic [SubCores-1:0][NumParts-1:0] budget_next;
  logic reclaim_blocked;

  always_comb begin
    reclaim_blocked = 1'b0;
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        logic arrives;
        arrives = mem_in_i[s].valid && (in_part[s] == PartW'(p)) && !mem_in_i[s].meta.reclaimed;
        budget_next[s][p] = (((used_q[s][p] & ~reclaimed_q[s][p]) != '0) || arrives) &&
                            ctx_free_next_i[p];
        reclaim_blocked |= budget_next[s][p];
      end
    end
  end

  // Take one queue every two cycles, while its context is free for the cycle after. A queue whose
  // best class is reclaimed is taken only when no in-budget queue could be taken in the next
  // cycle, because the take holds the adders through that cycle. Each sub-core first offers its
  // best queue, taking equal keys within one sub-core, which only occur while the rank is reset,
  // lowest partition first. Equal offers of one partition then go to the sub-core that did not win
  // that partition's last such tie, and equal offers of different partitions to the sub-core that
  // did not win the last tie between partitions. Reclaimed ties keep records of their own.
  logic pick_q;
  logic pick_valid;
  subcore_t pick_sub;
  part_t pick;
  logic pick_tie;
  logic pick_own_tie;
  logic pick_reclaimed;
  subcore_t [1:0] tie_q;
  subcore_t [1:0][NumParts-1:0] own_tie_q;
  logic [SubCores-1:0][NumParts-1:0] eligible;
  logic [SubCores-1:0][NumParts-1:0] queue_reclaimed;
  logic [SubCores-1:0][NumParts-1:0][PartW:0] key;
  logic [SubCores-1:0][NumParts-1:0] offer;

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        queue_reclaimed[s][p] = ((used_q[s][p] & ~reclaimed_q[s][p]) == '0);
        eligible[s][p] = (used_q[s][p] != '0) && ctx_free_i[p] && !flush_q[p] && !pick_q &&
                         !(queue_reclaimed[s][p] && reclaim_blocked);
        key[s][p] = rank_key(rank_q[s], PartW'(p), queue_reclaimed[s][p]);
      end
    end

    // Find the best queue of each sub-core
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        offer[s][p] = eligible[s][p];
        for (int o = 0; o < NumParts; o++) begin
          if ((o != p) && eligible[s][o] && ((key[s][o] > key[s][p]) ||
              ((key[s][o] == key[s][p]) && (o < p)))) begin
            offer[s][p] = 1'b0;
          end
        end
      end
    end

    // Compare the offers of the sub-cores
    pick_valid = 1'b0;
    pick_sub = '0;
    pick = '0;
    pick_tie = 1'b0;
    pick_own_tie = 1'b0;
    pick_reclaimed = 1'b0;
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        logic wins;
        logic tied;
        logic own_tied;
        wins = offer[s][p];
        tied = 1'b0;
        own_tied = 1'b0;
        for (int t = 0; t < SubCores; t++) begin
          for (int o = 0; o < NumParts; o++) begin
            if ((t != s) && offer[t][o]) begin
              if ((key[t][o] > key[s][p]) || ((key[t][o] == key[s][p]) &&
                  (((o == p) && (own_tie_q[queue_reclaimed[s][p]][p] == SubCoreW'(t))) ||
                   ((o != p) && (tie_q[queue_reclaimed[s][p]] == SubCoreW'(t)))))) begin
                wins = 1'b0;
              end
              if (key[t][o] == key[s][p]) begin
                tied |= (o != p);
                own_tied |= (o == p);
              end
            end
          end
        end
        if (wins) begin
          pick_valid = 1'b1;
          pick_sub = SubCoreW'(s);
          pick = PartW'(p);
          pick_tie = tied;
          pick_own_tie = own_tied;
          pick_reclaimed = queue_reclaimed[s][p];
        end
      end
    end
  end

  // Index the queue rows by a sub-core number that is the constant 0 with one sub-core
  subcore_t pick_row;

  assign pick_row = (SubCores > 1) ? pick_sub : '0;

  // Note the loser of each tie in the records of its class, the partition's own bit for a tie
  // within one partition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_q <= '0;
      own_tie_q <= '0;
    end else begin
      if (pick_valid && pick_tie) begin
        tie_q[pick_reclaimed] <= ~pick_sub;
      end
      if (pick_valid && pick_own_tie) begin
        own_tie_q[pick_reclaimed][pick] <= ~pick_sub;
      end
    end
  end

  // Move places and credits
  always_comb begin
    used_d = used_q;
    handing_d = handing_q;
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        logic take;
        logic handed;
        logic leave;
        logic [Places-1:0] staying;
        logic [CountW-1:0] dropped;
        take = issue_i[s].valid && (issue_i[s].inst.pipe == PIPE_MEM) &&
               (issue_i[s].part == PartW'(p));
        handed = mem_in_i[s].valid && (in_part[s] == PartW'(p));
        leave = pick_valid && (pick_sub == SubCoreW'(s)) && (pick == PartW'(p));
        if (leave) begin
          used_d[s][p][head_q[s][p]] = 1'b0;
        end
        staying = used_d[s][p];
        dropped = part_flush_i[p] ? count_used(staying) : '0;
        if (in_write[s] && (in_part[s] == PartW'(p))) begin
          used_d[s][p][tail_q[s][p]] = 1'b1;
        end
        if (part_flush_i[p]) begin
          used_d[s][p] = '0;
        end
        handing_d[s][p] = handing_q[s][p] + CountW'(take) - CountW'(handed);
        credit_d[s][p] = credit_q[s][p] - MemCreditW'(take) + MemCreditW'(leave) +
                         MemCreditW'(in_drop[s] && (in_part[s] == PartW'(p))) +
                         MemCreditW'(dropped);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      reclaimed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      handing_q <= '0;
      credit_q <= '{default: '{default: MemCreditW'(MemCredits)}};
      pick_q <= 1'b0;
    end else begin
      used_q <= used_d;
      handing_q <= handing_d;
      credit_q <= credit_d;
      pick_q <= pick_valid;
      if (pick_valid) begin
        head_q[pick_row][pick] <= next_place(head_q[pick_row][pick]);
      end
      for (int s = 0; s < SubCores; s++) begin
        if (in_write[s]) begin
          tail_q[s][in_part[s]] <= next_place(tail_q[s][in_part[s]]);
          reclaimed_q[s][in_part[s]][tail_q[s][in_part[s]]] <= mem_in_i[s].meta.reclaimed;
        end
      end
      for (int s = 0; s < SubCores; s++) begin
        for (int p = 0; p < NumParts; p++) begin
          if (part_flush_i[p]) begin
            head_q[s][p] <= '0;
            tail_q[s][p] <= '0;
          end
        end
      end
    end
  end

  assign mem_credit_o = credit_q;

  // Hold whole instructions in registers, one row of places per queue. The places are too few
  // for a macro and too wide for a register array of the wrapper. The place is chosen by
  // comparing with each index, because a place number past the last place must select nothing.
  logic [SubCores-1:0][NumParts-1:0][Places-1:0][WordW-1:0] place_q;
  logic [WordW-1:0] place_rd;
  logic [WordW-1:0] read_q;
  subcore_t read_sub_q;

  always_comb begin
    place_rd = '0;
    for (int i = 0; i < Places; i++) begin
      if (head_q[pick_row][pick] == PlaceW'(i)) begin
        place_rd = place_q[pick_row][pick][i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SubCores; s++) begin
      for (int i = 0; i < Places; i++) begin
        if (in_write[s] && (tail_q[s][in_part[s]] == PlaceW'(i))) begin
          place_q[s][in_part[s]][i] <= {mem_in_entry_i[s], mem_in_i[s]};
        end
      end
    end
    if (pick_valid) begin
      read_q <= place_rd;
      read_sub_q <= pick_sub;
    end
  end

  // Present the instruction read in the cycle before
  always_comb begin
    inst_o = read_q[$bits(mem_in_t)-1:0];
    inst_o.valid = pick_q;
  end

  assign inst_valid_o = pick_q;
  assign inst_entry_o = read_q[WordW-1-:TrkW];
  assign inst_subcore_o = (SubCores > 1) ? read_sub_q : '0;

  // Report partitions with a place not free in either sub-core
  always_comb begin
    part_busy_o = '0;
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        part_busy_o[p] |= (credit_q[s][p] != MemCreditW'(MemCredits));
      end
    end
  end

  // Check the places
  `KSC_ASSERT_IF(PickHasInstruction, pick_valid, used_q[pick_row][pick][head_q[pick_row][pick]])
  `KSC_ASSERT_IF(PlaceReadInRange, pick_valid, 32'(head_q[pick_row][pick]) < Places)
  `KSC_ASSERT_IF(PickSubCoreInRange, pick_valid, 32'(pick_sub) < SubCores)
  `KSC_ASSERT_IF(PickWhenEligible, eligible != '0, pick_valid)
  for (genvar s = 0; s < SubCores; s++) begin : g_sub
    `KSC_ASSERT_IF(QueueWriteHasRoom, in_write[s], !used_q[s][in_part[s]][tail_q[s][in_part[s]]])
    `KSC_ASSERT_IF(PlaceWriteInRange, in_write[s], 32'(tail_q[s][in_part[s]]) < Places)
    for (genvar p = 0; p < NumParts; p++) begin : g_part
      `KSC_ASSERT(CreditConserved, 32'(credit_q[s][p]) + 32'(count_used(used_q[s][p]
                  )) + 32'(handing_q[s][p]) == MemCredits)
      `KSC_ASSERT_IF(IssueHasCredit,
                     issue_i[s].valid && (issue_i[s].inst.pipe == PIPE_MEM) &&
                     (issue_i[s].part == PartW'(p)), credit_q[s][p] != '0)
      `KSC_ASSERT_IF(HandOverWasIssued, mem_in_i[s].valid && (in_part[s] == PartW'(p)),
                     handing_q[s][p] != '0)
    end
  end

  // Check that a reclaimed take left the cycle of its hold to no in-budget queue
`ifdef KSC_ASSERTIONS_ON
  logic pick_reclaimed_q;
  logic [SubCores-1:0][NumParts-1:0] budget_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_reclaimed_q <= 1'b0;
    end else begin
      pick_reclaimed_q <= pick_valid && pick_reclaimed;
    end
  end

  always_comb begin
    for (int s = 0; s < SubCores; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        budget_ready[s][p] = ((used_q[s][p] & ~reclaimed_q[s][p]) != '0) && ctx_free_i[p] &&
                             !flush_q[p];
      end
    end
  end

  `KSC_ASSERT_IF(ReclaimedTakeHoldFree, pick_reclaimed_q, budget_ready == '0)
`endif

  // Check that the ties of each partition's own queues alternate, whatever ties between partitions
  // come between them, and that the two kinds of tie keep separate turns, each class on its own
`ifdef KSC_ASSERTIONS_ON
  if (SubCores > 1) begin : g_tie_check
    logic [1:0][NumParts-1:0] own_seen_q;
    subcore_t [1:0][NumParts-1:0] own_winner_q;
    logic [1:0] part_seen_q;
    subcore_t [1:0] part_winner_q;
    logic [1:0] part_last_q;
    logic own_tie;
    logic part_tie;
    logic cls;
    subcore_t other;

    always_comb begin
      other = ~pick_sub;
      cls = pick_reclaimed;
      own_tie = pick_valid && offer[other][pick] && (key[other][pick] == key[pick_sub][pick]);
      part_tie = 1'b0;
      for (int o = 0; o < NumParts; o++) begin
        if ((o != 32'(pick)) && offer[other][o] && (key[other][o] == key[pick_sub][pick])) begin
          part_tie = pick_valid;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        own_seen_q <= '0;
        own_winner_q <= '0;
        part_seen_q <= '0;
        part_winner_q <= '0;
        part_last_q <= '0;
      end else begin
        if (own_tie) begin
          own_seen_q[cls][pick] <= 1'b1;
          own_winner_q[cls][pick] <= pick_sub;
          part_last_q[cls] <= 1'b0;
        end
        if (part_tie) begin
          part_seen_q[cls] <= 1'b1;
          part_winner_q[cls] <= pick_sub;
          part_last_q[cls] <= 1'b1;
        end
      end
    end

    `KSC_ASSERT_IF(OwnTieAlternates, own_tie,
                   pick_sub == (own_seen_q[cls][pick] ? ~own_winner_q[cls][pick] : '0))
    `KSC_ASSERT_IF(PartTieAlternates, part_tie,
                   pick_sub == (part_seen_q[cls] ? ~part_winner_q[cls] : '0))
    `KSC_COVER(OwnTieAfterPartTie, own_tie && own_seen_q[cls][pick] && part_last_q[cls] &&
               (pick_sub == part_winner_q[cls]))
  end
`endif

endmodule
